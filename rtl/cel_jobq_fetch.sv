// Descriptor prefetch: read requests, in-order decode into the prefetch buffer and the head entry.
module cel_jobq_fetch
  import cel_pkg::*;
#(
    parameter int unsigned DESC_PREFETCH = DESC_PREFETCH_DEFAULT
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic                           stopped_i,
    input  logic                           ring_reset_i,
    input  logic          [AXI_ADDR_W-1:6] ring_base_i,
    input  logic          [           5:0] ring_mask_i,
    input  logic          [RING_IDX_W-1:0] ring_prod_i,
    // head of the ring, advanced by the job starter
    input  logic          [RING_IDX_W-1:0] cons_i,
    input  logic                           head_pop_i,
    output logic                           head_valid_o,
    output job_t                           head_job_o,
    output logic                           head_bad_addr_o,
    output logic                           head_bus_error_o,
    // descriptor reads
    output logic                           desc_cmd_valid_o,
    input  logic                           desc_cmd_ready_i,
    output dma_read_cmd_t                  desc_cmd_o,
    input  logic                           desc_valid_i,
    output logic                           desc_ready_o,
    input  bs_beat_t                       desc_i,
    input  logic                           desc_done_i,
    input  logic                           desc_error_i,
    output logic                           idle_o
);
  `include "cel_assert.svh"

  localparam int unsigned SLOT_IDX_W = $clog2(DESC_PREFETCH);
  localparam int unsigned OUT_W = $clog2(DESC_PREFETCH + 1);
  localparam int unsigned DESC_BEATS = JOB_DESC_BYTES / 8;
  localparam int unsigned FETCH_LOW_W = 6;
  localparam int unsigned BASE_MID_W = 14;
  localparam int unsigned BASE_MID_LSB = 6 + FETCH_LOW_W;
  localparam int unsigned BASE_HIGH_LSB = BASE_MID_LSB + BASE_MID_W;
  localparam int unsigned BASE_HIGH_W = AXI_ADDR_W - BASE_HIGH_LSB;

  typedef struct packed {
    logic [7:0]            opcode;
    logic [7:0]            flags;
    logic [7:0]            set;
    logic [7:0]            slot;
    logic [31:0]           tag;
    logic [AXI_ADDR_W-1:0] msg_addr;
    logic [LEN_W-1:0]      msg_len;
    logic [AXI_ADDR_W-1:0] sig_addr;
    logic [LEN_W-1:0]      sig_len;
    logic [AXI_ADDR_W-1:0] pk_addr;
    logic [LEN_W-1:0]      pk_len;
    logic                  bad_addr;
    logic                  bus_error;
  } entry_t;

  entry_t                  entry_q     [DESC_PREFETCH];
  logic   [RING_IDX_W-1:0] fetch_q;
  logic   [RING_IDX_W-1:0] fill_q;
  logic   [SLOT_IDX_W-1:0] fill_slot_q;
  logic   [SLOT_IDX_W-1:0] head_slot_q;
  logic   [           2:0] beat_q;
  logic                    req_q;
  logic                    req_stale_q;
  logic   [AXI_ADDR_W-1:0] req_addr_q;
  logic   [     OUT_W-1:0] out_q;
  logic   [     OUT_W-1:0] stale_q;
  logic   [RING_IDX_W-1:0] ahead;
  logic                    req_take;
  logic                    want;
  logic                    rewind;
  logic                    stale_beat;
  logic                    beat_take;

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    if (slot == SLOT_IDX_W'(DESC_PREFETCH - 1)) return '0;
    return slot + 1'b1;
  endfunction

  // read address a cycle ahead
  logic [            FETCH_LOW_W:0] fetch_low_q;  // carry on top
  logic [AXI_ADDR_W-1:BASE_MID_LSB] base_high_next_q;
  logic [             BASE_MID_W:0] base_mid_next_q;  // carry on top
  logic [                      1:0] fetch_moved_q;

  // READ REQUESTS
  // The low six bits of the read address with their carry are registered a
  // cycle ahead of the request, and the high part of the ring base plus one
  // in two steps of 14 bits, so only a select feeds req_addr_q. A request
  // waits two cycles after a ring reset or a rewind moves fetch_q or the
  // base, and the reset values match the ring base's. Requests are two cycles
  // apart otherwise.
  assign ahead = fetch_q - cons_i;
  assign want = enable_i && !stopped_i && !ring_reset_i && (fetch_moved_q == '0) &&
      (fetch_q != ring_prod_i) && (ahead < RING_IDX_W'(DESC_PREFETCH)) && (stale_q == '0);
  assign req_take = req_q && desc_cmd_ready_i;

  // A disabled ring drops its prefetched descriptors, so a quiesced engine
  // reaches idle. They are read again once the ring is enabled.
  assign rewind = !enable_i && !req_q && (out_q == '0) && (fetch_q != cons_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= 1'b0;
      req_stale_q <= 1'b0;
      req_addr_q  <= '0;
      fetch_q     <= '0;
    end else begin
      if (req_take) begin
        req_q <= 1'b0;
      end else if (!req_q && want) begin
        req_q <= 1'b1;
        req_stale_q <= 1'b0;
        req_addr_q <= {
          fetch_low_q[FETCH_LOW_W] ? base_high_next_q : ring_base_i[AXI_ADDR_W-1:BASE_MID_LSB],
          fetch_low_q[FETCH_LOW_W-1:0],
          6'd0
        };
      end
      if (!req_q && want) fetch_q <= fetch_q + 1'b1;
      if (ring_reset_i) begin
        fetch_q     <= '0;
        req_stale_q <= req_q && !req_take;
      end else if (rewind) begin
        fetch_q <= cons_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_low_q      <= '0;
      base_mid_next_q  <= (BASE_MID_W + 1)'(1);
      base_high_next_q <= (AXI_ADDR_W - BASE_MID_LSB)'(1);
      fetch_moved_q    <= '0;
    end else begin
      fetch_low_q <= {1'b0, ring_base_i[FETCH_LOW_W+5:6]} + {1'b0, fetch_q[5:0] & ring_mask_i};
      base_mid_next_q <= {1'b0, ring_base_i[BASE_HIGH_LSB-1:BASE_MID_LSB]} + 1'b1;
      base_high_next_q <= {
        ring_base_i[AXI_ADDR_W-1:BASE_HIGH_LSB] + BASE_HIGH_W'(base_mid_next_q[BASE_MID_W]),
        base_mid_next_q[BASE_MID_W-1:0]
      };
      fetch_moved_q <= {fetch_moved_q[0], ring_reset_i || rewind};
    end
  end

  assign desc_cmd_valid_o = req_q;
  assign desc_cmd_o = '{addr: req_addr_q, len: LEN_W'(JOB_DESC_BYTES), dst: RDST_SHAKE};

  // DESCRIPTOR DATA
  // Reads in flight at a ring reset still return; their beats are dropped.
  assign desc_ready_o = 1'b1;
  assign stale_beat = (stale_q != '0);
  assign beat_take = desc_valid_i && !stale_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= '0;
      stale_q <= '0;
    end else begin
      out_q <= out_q + OUT_W'(req_take) - OUT_W'(desc_done_i);
      if (ring_reset_i) begin
        stale_q <= out_q + OUT_W'(req_take) - OUT_W'(desc_done_i);
      end else begin
        stale_q <= stale_q + OUT_W'(req_take && req_stale_q) - OUT_W'(desc_done_i && stale_beat);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      fill_q      <= '0;
      fill_slot_q <= '0;
    end else begin
      if (desc_valid_i) beat_q <= desc_i.last ? 3'd0 : beat_q + 1'b1;
      if (desc_done_i && !stale_beat) begin
        fill_q      <= fill_q + 1'b1;
        fill_slot_q <= next_slot(fill_slot_q);
      end
      if (ring_reset_i) begin
        fill_q      <= '0;
        fill_slot_q <= '0;
      end else if (rewind) begin
        fill_q      <= cons_i;
        fill_slot_q <= head_slot_q;
      end
    end
  end

  // fields of a beat, byte 8 k of the descriptor at bit 0
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      unique case (beat_q)
        3'd0: begin
          entry_q[fill_slot_q].opcode    <= desc_i.data[7:0];
          entry_q[fill_slot_q].flags     <= desc_i.data[15:8];
          entry_q[fill_slot_q].set       <= desc_i.data[23:16];
          entry_q[fill_slot_q].slot      <= desc_i.data[31:24];
          entry_q[fill_slot_q].tag       <= desc_i.data[63:32];
          entry_q[fill_slot_q].bad_addr  <= 1'b0;
          entry_q[fill_slot_q].bus_error <= 1'b0;
        end
        3'd1: begin
          entry_q[fill_slot_q].msg_addr <= desc_i.data[AXI_ADDR_W-1:0];
          if (desc_i.data[63:AXI_ADDR_W] != '0) entry_q[fill_slot_q].bad_addr <= 1'b1;
        end
        3'd2: begin
          entry_q[fill_slot_q].msg_len <= desc_i.data[31:0];
          entry_q[fill_slot_q].sig_len <= desc_i.data[63:32];
        end
        3'd3: begin
          entry_q[fill_slot_q].sig_addr <= desc_i.data[AXI_ADDR_W-1:0];
          if (desc_i.data[63:AXI_ADDR_W] != '0) entry_q[fill_slot_q].bad_addr <= 1'b1;
        end
        3'd4: begin
          entry_q[fill_slot_q].pk_addr <= desc_i.data[AXI_ADDR_W-1:0];
          if (desc_i.data[63:AXI_ADDR_W] != '0) entry_q[fill_slot_q].bad_addr <= 1'b1;
        end
        3'd5: entry_q[fill_slot_q].pk_len <= desc_i.data[31:0];
        default: ;
      endcase
    end
    if (desc_done_i && !stale_beat && desc_error_i) entry_q[fill_slot_q].bus_error <= 1'b1;
  end

  // HEAD ENTRY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q <= '0;
    end else if (ring_reset_i) begin
      head_slot_q <= '0;
    end else if (head_pop_i) begin
      head_slot_q <= next_slot(head_slot_q);
    end
  end

  assign head_valid_o = (fill_q != cons_i) && !ring_reset_i;
  assign head_bad_addr_o = entry_q[head_slot_q].bad_addr;
  assign head_bus_error_o = entry_q[head_slot_q].bus_error;
  assign head_job_o = '{
          opcode: entry_q[head_slot_q].opcode,
          flags: entry_q[head_slot_q].flags,
          set: entry_q[head_slot_q].set,
          slot: entry_q[head_slot_q].slot,
          tag: entry_q[head_slot_q].tag,
          ring_idx: cons_i,
          msg_addr: entry_q[head_slot_q].msg_addr,
          msg_len: entry_q[head_slot_q].msg_len,
          sig_addr: entry_q[head_slot_q].sig_addr,
          sig_len: entry_q[head_slot_q].sig_len,
          pk_addr: entry_q[head_slot_q].pk_addr,
          pk_len: entry_q[head_slot_q].pk_len
      };

  assign idle_o = (fetch_q == cons_i) && !req_q && (out_q == '0) && (stale_q == '0);

  // ASSERTIONS
  logic [AXI_ADDR_W-1:0] req_addr_of_index;

  assign req_addr_of_index = {
    ring_base_i + (AXI_ADDR_W - 6)'(6'(fetch_q[5:0] - 6'd1) & ring_mask_i), 6'd0
  };

  `CEL_ASSERT_HANDSHAKE(DescCmdHold, desc_cmd_valid_o, desc_cmd_ready_i, desc_cmd_o, ring_reset_i)
  `CEL_ASSERT(PrefetchWindow, (fetch_q - cons_i) <= RING_IDX_W'(DESC_PREFETCH))
  `CEL_ASSERT(FillBehindFetch, (fill_q - cons_i) <= (fetch_q - cons_i))
  `CEL_ASSERT(ReadsInFlight, out_q <= OUT_W'(DESC_PREFETCH))
  `CEL_ASSERT(DescBeatsWhole, (desc_valid_i && desc_i.last) |-> (beat_q == 3'(DESC_BEATS - 1)))
  `CEL_ASSERT(DescBeatsFull, desc_valid_i |-> (desc_i.nbytes == 4'd8))
  `CEL_ASSERT(HeadPopValid, head_pop_i |-> head_valid_o)
  `CEL_ASSERT(FetchAddrOfIndex, (req_q && !req_stale_q) |-> (req_addr_q == req_addr_of_index))
endmodule
