// Proof model of the single-port RAM wrapper for the key-slot miter.
module cel_ram_1p #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);
  // The miter checks that both copies send the same requests and the same
  // public write data, so a public word holds the same value in both. A read
  // of it returns a value shared by the copies, taken from the miter. A word
  // of the seed_sk half returns a codeword of its own in each copy, because
  // seed_sk is written through the encoder like every other word. Its data
  // bits are the copy's own seed_i bytes, which the miter draws freely for
  // each copy.
  logic [WIDTH-1:0] secret_data;
  logic [WIDTH-1:0] public_data;
  logic             secret;
  logic [WIDTH-1:0] rdata_q;

  if (WIDTH > 64) begin : g_seed
    logic [63:0] secret_bits;
    logic [WIDTH-65:0] secret_check;

    // seed words {slot, half, word}: half 0 holds seed_sk
    cel_secded_enc #(
        .DATA_W(64)
    ) u_enc (
        .data_i (secret_bits),
        .check_o(secret_check)
    );

    assign secret_bits = cel_keys.seed_i.data;
    assign secret_data = {secret_check, secret_bits};
    assign public_data = WIDTH'(cel_keys_formal.seed_oracle_i);
    assign secret = !addr_i[3];
  end else begin : g_s
    assign secret_data = '0;
    assign public_data = WIDTH'(cel_keys_formal.s_oracle_i);
    assign secret = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) rdata_q <= secret ? secret_data : public_data;
  end

  assign rdata_o = rdata_q;
endmodule
