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
    // the head entry failed its parity check, and whether its tag did
    output logic                           head_parity_error_o,
    output logic                           head_tag_error_o,
    // descriptor reads
    output logic                           desc_cmd_valid_o,
    input  logic                           desc_cmd_ready_i,
    output dma_read_cmd_t                  desc_cmd_o,
    input  logic                           desc_valid_i,
    output logic                           desc_ready_o,
    input  bs_beat_t                       desc_i,
    input  logic                           desc_done_i,
    input  logic                           desc_error_i,
    // a check of the fetch counters or of the read address failed
    output logic                           error_o,
    output logic                           repaired_o,           // a count pair repaired itself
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
  localparam int unsigned ENTRY_PARITY_W = 8;
  localparam int unsigned PAR_TAG = 6;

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
  } desc_t;

  typedef struct packed {
    desc_t                     desc;
    logic [ENTRY_PARITY_W-1:0] parity;          // groups as in desc_parity
    logic                      bad_addr;
    logic                      bad_addr_copy;
    logic                      bus_error;
    logic                      bus_error_copy;
  } entry_t;

  // read and fill positions, held as a checked pair
  typedef struct packed {
    logic shown;  // the request was offered to the DMA
    logic [RING_IDX_W-1:0] fetch;
    logic [RING_IDX_W-1:0] fill;
    logic [SLOT_IDX_W-1:0] fill_slot;
    logic [SLOT_IDX_W-1:0] head_slot;
    logic [2:0] beat;
    logic [OUT_W-1:0] out;
    logic [OUT_W-1:0] stale;
    logic req;
    logic req_stale;
    logic [1:0] moved;  // cycles since the fetch index or the base moved
  } count_t;

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    if (slot == SLOT_IDX_W'(DESC_PREFETCH - 1)) return '0;
    return slot + 1'b1;
  endfunction

  function automatic logic [ENTRY_PARITY_W-1:0] desc_parity(input desc_t desc);
    return {
      ^desc.pk_len,
      ^desc.tag,
      ^desc.pk_addr,
      ^desc.sig_addr,
      ^desc.sig_len,
      ^desc.msg_len,
      ^desc.msg_addr,
      ^{desc.opcode, desc.flags, desc.set, desc.slot}
    };
  endfunction

  // flag copies and parity kept apart from the fields in synthesis
  (* keep *)
  entry_t                             entry_q                          [DESC_PREFETCH];
  count_t                             count;
  count_t                             count_d;
  logic                               count_error;
  (* keep *)
  logic   [           AXI_ADDR_W-1:0] req_addr_q;
  (* keep *)
  logic   [           AXI_ADDR_W-1:0] req_addr_copy_q;
  (* keep *)
  logic                               req_addr_parity_q;
  logic   [           AXI_ADDR_W-1:0] req_addr;
  logic   [           AXI_ADDR_W-1:0] req_addr_next;
  logic   [           AXI_ADDR_W-1:0] req_addr_next_copy;
  logic                               req_addr_value_bad;
  logic                               req_addr_agree;
  logic                               req_addr_error;
  logic                               withdraw;
  logic   [           RING_IDX_W-1:0] ahead;
  logic                               req_take;
  logic                               want;
  logic                               rewind;
  logic                               stale_beat;
  logic                               beat_take;

  // read address a cycle ahead, built twice
  (* keep *)
  logic   [            FETCH_LOW_W:0] fetch_low_q;  // carry on top
  (* keep *)
  logic   [AXI_ADDR_W-1:BASE_MID_LSB] base_high_next_q;
  (* keep *)
  logic   [             BASE_MID_W:0] base_mid_next_q;  // carry on top
  (* keep *)
  logic   [            FETCH_LOW_W:0] fetch_low_copy_q;
  (* keep *)
  logic   [AXI_ADDR_W-1:BASE_MID_LSB] base_high_next_copy_q;
  (* keep *)
  logic   [             BASE_MID_W:0] base_mid_next_copy_q;

  // READ REQUESTS
  // The low six bits of the read address with their carry are registered a
  // cycle ahead of the request, and the high part of the ring base plus one
  // in two steps of 14 bits, so only a select feeds req_addr_q. A request
  // waits two cycles after a ring reset or a rewind moves the fetch index or
  // the base, and the reset values match the ring base's. Requests are two
  // cycles apart otherwise. The address is built twice. A request is offered
  // only while both copies agree, and one whose copies disagree before it is
  // offered is withdrawn and made again once the steps have settled. Once
  // offered, the first copy carries parity, so the copy with good parity
  // drives the port and the other is repaired.
  assign ahead = count.fetch - cons_i;
  assign want = enable_i && !stopped_i && !ring_reset_i && (count.moved == '0) &&
      (count.fetch != ring_prod_i) && (ahead < RING_IDX_W'(DESC_PREFETCH)) && (count.stale == '0);
  assign req_take = desc_cmd_valid_o && desc_cmd_ready_i;

  // A disabled ring drops its prefetched descriptors, so a quiesced engine
  // reaches idle. They are read again once the ring is enabled.
  assign rewind = !enable_i && !count.req && (count.out == '0) && (count.fetch != cons_i);

  assign req_addr_next = {
    fetch_low_q[FETCH_LOW_W] ? base_high_next_q : ring_base_i[AXI_ADDR_W-1:BASE_MID_LSB],
    fetch_low_q[FETCH_LOW_W-1:0],
    6'd0
  };
  assign req_addr_next_copy = {
    fetch_low_copy_q[FETCH_LOW_W] ? base_high_next_copy_q : ring_base_i[AXI_ADDR_W-1:BASE_MID_LSB],
    fetch_low_copy_q[FETCH_LOW_W-1:0],
    6'd0
  };
  assign req_addr_value_bad = (^req_addr_q) != req_addr_parity_q;
  assign req_addr_agree = req_addr_q == req_addr_copy_q;
  assign req_addr = req_addr_value_bad ? req_addr_copy_q : req_addr_q;
  assign req_addr_error = count.req && count.shown && (req_addr_value_bad || !req_addr_agree);
  assign withdraw = count.req && !count.shown && !req_addr_agree;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_addr_q        <= '0;
      req_addr_parity_q <= 1'b0;
      req_addr_copy_q   <= '0;
    end else if (!count.req && want) begin
      req_addr_q        <= req_addr_next;
      req_addr_parity_q <= ^req_addr_next;
      req_addr_copy_q   <= req_addr_next_copy;
    end else if (req_addr_error) begin
      req_addr_q        <= req_addr;
      req_addr_parity_q <= ^req_addr;
      req_addr_copy_q   <= req_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_low_q           <= '0;
      base_mid_next_q       <= (BASE_MID_W + 1)'(1);
      base_high_next_q      <= (AXI_ADDR_W - BASE_MID_LSB)'(1);
      fetch_low_copy_q      <= '0;
      base_mid_next_copy_q  <= (BASE_MID_W + 1)'(1);
      base_high_next_copy_q <= (AXI_ADDR_W - BASE_MID_LSB)'(1);
    end else begin
      fetch_low_q <= {1'b0, ring_base_i[FETCH_LOW_W+5:6]} + {1'b0, count.fetch[5:0] & ring_mask_i};
      base_mid_next_q <= {1'b0, ring_base_i[BASE_HIGH_LSB-1:BASE_MID_LSB]} + 1'b1;
      base_high_next_q <= {
        ring_base_i[AXI_ADDR_W-1:BASE_HIGH_LSB] + BASE_HIGH_W'(base_mid_next_q[BASE_MID_W]),
        base_mid_next_q[BASE_MID_W-1:0]
      };
      fetch_low_copy_q <= {1'b0, ring_base_i[FETCH_LOW_W+5:6]} +
          {1'b0, count.fetch[5:0] & ring_mask_i};
      base_mid_next_copy_q <= {1'b0, ring_base_i[BASE_HIGH_LSB-1:BASE_MID_LSB]} + 1'b1;
      base_high_next_copy_q <= {
        ring_base_i[AXI_ADDR_W-1:BASE_HIGH_LSB] + BASE_HIGH_W'(base_mid_next_copy_q[BASE_MID_W]),
        base_mid_next_copy_q[BASE_MID_W-1:0]
      };
    end
  end

  assign desc_cmd_valid_o = count.req && (count.shown || req_addr_agree);
  assign desc_cmd_o = '{addr: req_addr, len: LEN_W'(JOB_DESC_BYTES), dst: RDST_SHAKE};

  // DESCRIPTOR DATA
  // Reads in flight at a ring reset still return; their beats are dropped.
  assign desc_ready_o = 1'b1;
  assign stale_beat = (count.stale != '0);
  assign beat_take = desc_valid_i && !stale_beat;

  // COUNTERS
  always_comb begin
    count_d = count;

    // requests
    if (req_take || withdraw) begin
      count_d.req   = 1'b0;
      count_d.shown = 1'b0;
    end else if (!count.req && want) begin
      count_d.req = 1'b1;
      count_d.req_stale = 1'b0;
      count_d.shown = 1'b0;
    end else if (desc_cmd_valid_o) begin
      count_d.shown = 1'b1;
    end
    if (!count.req && want) count_d.fetch = count.fetch + 1'b1;
    if (withdraw) count_d.fetch = count.fetch - 1'b1;
    if (ring_reset_i) begin
      count_d.fetch     = '0;
      count_d.req_stale = count.req && !req_take && !withdraw;
    end else if (rewind) begin
      count_d.fetch = cons_i;
    end
    count_d.moved = {count.moved[0], ring_reset_i || rewind || withdraw};

    // reads in flight
    count_d.out   = count.out + OUT_W'(req_take) - OUT_W'(desc_done_i);
    if (ring_reset_i) begin
      count_d.stale = count_d.out;
    end else begin
      count_d.stale = count.stale + OUT_W'(req_take && count.req_stale) -
          OUT_W'(desc_done_i && stale_beat);
    end

    // fill
    if (desc_valid_i) count_d.beat = desc_i.last ? 3'd0 : count.beat + 1'b1;
    if (desc_done_i && !stale_beat) begin
      count_d.fill      = count.fill + 1'b1;
      count_d.fill_slot = next_slot(count.fill_slot);
    end
    if (ring_reset_i) begin
      count_d.fill      = '0;
      count_d.fill_slot = '0;
    end else if (rewind) begin
      count_d.fill      = cons_i;
      count_d.fill_slot = count.head_slot;
    end

    // head
    if (ring_reset_i) begin
      count_d.head_slot = '0;
    end else if (head_pop_i) begin
      count_d.head_slot = next_slot(count.head_slot);
    end
  end

  cel_jobq_hold #(
      .WIDTH($bits(count_t))
  ) u_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (1'b1),
      .d_i    (count_d),
      .q_o    (count),
      .error_o(count_error)
  );

  assign error_o = count_error || req_addr_error || withdraw;
  assign repaired_o = count_error;

  // fields of a beat, byte 8 k of the descriptor at bit 0, each group with its parity
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      unique case (count.beat)
        3'd0: begin
          entry_q[count.fill_slot].desc.opcode     <= desc_i.data[7:0];
          entry_q[count.fill_slot].desc.flags      <= desc_i.data[15:8];
          entry_q[count.fill_slot].desc.set        <= desc_i.data[23:16];
          entry_q[count.fill_slot].desc.slot       <= desc_i.data[31:24];
          entry_q[count.fill_slot].desc.tag        <= desc_i.data[63:32];
          entry_q[count.fill_slot].parity[0]       <= ^desc_i.data[31:0];
          entry_q[count.fill_slot].parity[PAR_TAG] <= ^desc_i.data[63:32];
          entry_q[count.fill_slot].bad_addr        <= 1'b0;
          entry_q[count.fill_slot].bad_addr_copy   <= 1'b0;
          entry_q[count.fill_slot].bus_error       <= 1'b0;
          entry_q[count.fill_slot].bus_error_copy  <= 1'b0;
        end
        3'd1: begin
          entry_q[count.fill_slot].desc.msg_addr <= desc_i.data[AXI_ADDR_W-1:0];
          entry_q[count.fill_slot].parity[1] <= ^desc_i.data[AXI_ADDR_W-1:0];
          if (desc_i.data[63:AXI_ADDR_W] != '0) begin
            entry_q[count.fill_slot].bad_addr      <= 1'b1;
            entry_q[count.fill_slot].bad_addr_copy <= 1'b1;
          end
        end
        3'd2: begin
          entry_q[count.fill_slot].desc.msg_len <= desc_i.data[31:0];
          entry_q[count.fill_slot].desc.sig_len <= desc_i.data[63:32];
          entry_q[count.fill_slot].parity[2] <= ^desc_i.data[31:0];
          entry_q[count.fill_slot].parity[3] <= ^desc_i.data[63:32];
        end
        3'd3: begin
          entry_q[count.fill_slot].desc.sig_addr <= desc_i.data[AXI_ADDR_W-1:0];
          entry_q[count.fill_slot].parity[4] <= ^desc_i.data[AXI_ADDR_W-1:0];
          if (desc_i.data[63:AXI_ADDR_W] != '0) begin
            entry_q[count.fill_slot].bad_addr      <= 1'b1;
            entry_q[count.fill_slot].bad_addr_copy <= 1'b1;
          end
        end
        3'd4: begin
          entry_q[count.fill_slot].desc.pk_addr <= desc_i.data[AXI_ADDR_W-1:0];
          entry_q[count.fill_slot].parity[5] <= ^desc_i.data[AXI_ADDR_W-1:0];
          if (desc_i.data[63:AXI_ADDR_W] != '0) begin
            entry_q[count.fill_slot].bad_addr      <= 1'b1;
            entry_q[count.fill_slot].bad_addr_copy <= 1'b1;
          end
        end
        3'd5: begin
          entry_q[count.fill_slot].desc.pk_len <= desc_i.data[31:0];
          entry_q[count.fill_slot].parity[7]   <= ^desc_i.data[31:0];
        end
        default: ;
      endcase
    end
    if (desc_done_i && !stale_beat && desc_error_i) begin
      entry_q[count.fill_slot].bus_error      <= 1'b1;
      entry_q[count.fill_slot].bus_error_copy <= 1'b1;
    end
  end

  // HEAD ENTRY
  // An entry is checked only when its job is taken, so an upset in an entry
  // that holds no descriptor is no fault. The fields of a failed read are not
  // checked, because its job ends with BUS_ERROR and a zero tag.
  entry_t                      head;
  logic   [ENTRY_PARITY_W-1:0] head_parity_bad;

  assign head = entry_q[count.head_slot];
  assign head_parity_bad = desc_parity(head.desc) ^ head.parity;
  assign head_valid_o = (count.fill != cons_i) && !ring_reset_i;
  assign head_bad_addr_o = head.bad_addr;
  assign head_bus_error_o = head.bus_error;
  assign head_parity_error_o = (head.bus_error != head.bus_error_copy) ||
      (!head.bus_error && ((head.bad_addr != head.bad_addr_copy) || (head_parity_bad != '0)));
  assign head_tag_error_o = head_parity_bad[PAR_TAG];
  assign head_job_o = '{
          opcode: head.desc.opcode,
          flags: head.desc.flags,
          set: head.desc.set,
          slot: head.desc.slot,
          tag: head.desc.tag,
          ring_idx: cons_i,
          msg_addr: head.desc.msg_addr,
          msg_len: head.desc.msg_len,
          sig_addr: head.desc.sig_addr,
          sig_len: head.desc.sig_len,
          pk_addr: head.desc.pk_addr,
          pk_len: head.desc.pk_len
      };

  assign idle_o = (count.fetch == cons_i) && !count.req && (count.out == '0) && (count.stale == '0);

  // ASSERTIONS
  logic [AXI_ADDR_W-1:0] req_addr_of_index;

  assign req_addr_of_index = {
    ring_base_i + (AXI_ADDR_W - 6)'(6'(count.fetch[5:0] - 6'd1) & ring_mask_i), 6'd0
  };

  `CEL_ASSERT_HANDSHAKE(DescCmdHold, desc_cmd_valid_o, desc_cmd_ready_i, desc_cmd_o, ring_reset_i)
  `CEL_ASSERT(PrefetchWindow, (count.fetch - cons_i) <= RING_IDX_W'(DESC_PREFETCH))
  `CEL_ASSERT(FillBehindFetch, (count.fill - cons_i) <= (count.fetch - cons_i))
  `CEL_ASSERT(ReadsInFlight, count.out <= OUT_W'(DESC_PREFETCH))
  `CEL_ASSERT(DescBeatsWhole, (desc_valid_i && desc_i.last) |-> (count.beat == 3'(DESC_BEATS - 1)))
  `CEL_ASSERT(DescBeatsFull, desc_valid_i |-> (desc_i.nbytes == 4'd8))
  `CEL_ASSERT(HeadPopValid, head_pop_i |-> head_valid_o)
  `CEL_ASSERT(FetchAddrOfIndex,
              (desc_cmd_valid_o && !count.req_stale) |-> (desc_cmd_o.addr == req_addr_of_index))
endmodule
