// Reference sampling rules, written from the interface specification.
package sample_ref_pkg;

  localparam int MAX_T = 1024;

  typedef byte unsigned byte_q_t[$];
  typedef int int_q_t[$];

  function automatic int bit_length(int value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // Bit b of the object's byte string.
  function automatic int stream_bit(const ref byte_q_t stream, input int b);
    return (stream[b/8] >> (b % 8)) & 1;
  endfunction

  // Next candidate of the given width at bit position pos, or -1 when it needs
  // a bit beyond the budget.
  function automatic int candidate(const ref byte_q_t stream, input int budget, input int pos,
                                   input int width);
    int value = 0;
    if (pos + width > 8 * budget) return -1;
    for (int b = 0; b < width; b++) value |= stream_bit(stream, pos + b) << b;
    return value;
  endfunction

  // Rejection sampling of count elements. Returns 1 on a budget fault, with
  // the elements accepted before it in elems.
  function automatic bit reject(const ref byte_q_t stream, input int budget, input int width,
                                input int modulus, input bit nonzero, input int count,
                                ref int_q_t elems);
    int pos = 0;
    elems.delete();
    while (elems.size() < count) begin
      int value = candidate(stream, budget, pos, width);
      if (value < 0) return 1;
      pos += width;
      if (value < modulus && !(nonzero && value == 0)) elems.push_back(value);
    end
    return 0;
  endfunction

  // Fisher-Yates chall2 of weight w over t positions. Returns 1 on a budget
  // fault.
  function automatic bit chall2(const ref byte_q_t stream, input int budget, input int t,
                                input int w, output bit [MAX_T-1:0] bits);
    int pos = 0;
    bits = '0;
    for (int i = 0; i < w && i < t; i++) bits[i] = 1'b1;
    for (int i = t - 1; i >= 1; i--) begin
      int width = bit_length(i);
      int r;
      bit held;
      do begin
        r = candidate(stream, budget, pos, width);
        if (r < 0) return 1;
        pos += width;
      end while (r > i);
      held = bits[i];
      bits[i] = bits[r];
      bits[r] = held;
    end
    return 0;
  endfunction

  // Packs values of the given widths into bytes, least significant bit first,
  // padded with zero bits to a whole byte.
  function automatic void pack_bits(const ref int_q_t values, const ref int_q_t widths,
                                    ref byte_q_t bytes);
    int pos = 0;
    bytes.delete();
    foreach (values[j]) begin
      for (int b = 0; b < widths[j]; b++) begin
        if (pos % 8 == 0) bytes.push_back(8'h00);
        bytes[pos/8] |= 8'((values[j] >> b) & 1) << (pos % 8);
        pos++;
      end
    end
  endfunction

endpackage
