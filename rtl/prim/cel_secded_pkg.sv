// Extended Hamming code tables shared by the SECDED encoder and decoder.
package cel_secded_pkg;

  localparam int unsigned MAX_DATA_W = 512;
  localparam int unsigned MAX_HAMMING_W = 10;

  // Hamming check bits r with 2^r >= data + r + 1
  function automatic int unsigned hamming_bits(input int unsigned data_w);
    int unsigned r;
    r = 1;
    for (int unsigned i = 0; i < MAX_HAMMING_W; i++) begin
      if ((1 << r) < data_w + r + 1) r++;
    end
    return r;
  endfunction

  // Parity masks: data bit i takes the i-th codeword position that is not a
  // power of two, and check bit j covers the positions with bit j set.
  function automatic logic [MAX_HAMMING_W-1:0][MAX_DATA_W-1:0] parity_masks(
      input int unsigned data_w);
    logic [MAX_HAMMING_W-1:0][MAX_DATA_W-1:0] mask;
    int unsigned pos;
    mask = '0;
    pos = 3;
    for (int unsigned i = 0; i < MAX_DATA_W; i++) begin
      if ((pos & (pos - 1)) == 0) pos++;
      if (i < data_w) begin
        for (int unsigned j = 0; j < MAX_HAMMING_W; j++) begin
          mask[j][i] = pos[j];
        end
      end
      pos++;
    end
    return mask;
  endfunction

endpackage
