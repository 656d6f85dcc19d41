`verilator_config
// Macro models stand in for the PDK's SRAMs and follow their naming.
lint_off -rule DECLFILENAME -file "*/dv/sram/*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/sram/*"
// The package serves every unit, and a unit lint sees only the part it uses.
lint_off -rule UNUSEDPARAM -file "*/rtl/cel_pkg.sv"
// Assertion disable clauses sample the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_sample*.sv" -match "*rst_ni*"
// APB protection attributes are ignored by the register block.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_csr.sv" -match "*pprot_i*"
// Assertion disable clauses in the register block sample the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_csr*.sv" -match "*rst_ni*"
// DMA and job queue: status outputs of shared FIFOs and clients are left open where unused.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/cel_dma*"
lint_off -rule PINCONNECTEMPTY -file "*/rtl/cel_jobq*"
// DMA and job queue: assertions are disabled on the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_dma*"
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_jobq*"
// Shake: assertion disable clauses sample the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_shake*.sv" -match "*rst_ni*"
// Shake: the stored command keeps its secret and resume bits, which act only at accept.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_shake.sv" -match "*'cmd_q'*"
// Sequencer blocks take the shared job, set, job constant and micro-instruction structs whole and use a part of each.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_seq_*.sv" -match "*'cfg*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_seq_*.sv" -match "*'job*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_seq_issue.sv" -match "*'const_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_seq_issue.sv" -match "*'word_i'*"
// Unit masks are defined for every unit, whether or not a program waits on it.
lint_off -rule UNUSEDPARAM -file "*/rtl/cel_seq_pkg.sv"
// The seed source is chosen by the register block, so the sequencer does not need the test mode.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_seq.sv" -match "*'test_mode_i'*"
// Assertions disable on the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_seq*.sv"
// Key slots use the set's lambda and n - k only.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_keys.sv" -match "*'cfg_i'*"
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_keys.sv"
// Job queue: the ring base is 64-byte and the completion base 16-byte aligned, so their low bits are ignored.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_jobq.sv" -match "*'ring_base_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_jobq.sv" -match "*'cpl_base_i'*"
// Tree: the second entry of the seed stack and the FIFO level are not needed.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/cel_tree*"
// Tree: assertions are disabled on the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_tree*"
// Tree: the set struct and the command are taken whole and used in part.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_tree_verify.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_tree_verify.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_tree_sign.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_tree_sign.sv" -match "*'cmd_q'*"
// Pack: the command FIFO levels are not needed.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/cel_pack*"
// Pack: assertions are disabled on the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_pack*"
// Pack: the set struct, the command and section records are taken whole and used in part.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_pack_*.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_pack_*.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_pack_emit.sv" -match "*'section'*"
// Pack: section lengths come from the command, so the last flags of the inputs are not needed.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_pack_emit.sv" -match "*'tree_in_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_pack_emit.sv" -match "*'elem_beat'*"
// Arithmetic and matrix bank: the package serves both units, and each unit lint sees only part of it.
lint_off -rule UNUSEDPARAM -file "*/rtl/cel_arith_pkg.sv"
// Arithmetic and matrix bank: assertions are disabled on the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_arith*"
lint_off -rule SYNCASYNCNET -file "*/rtl/cel_mat*"
// Arithmetic and matrix bank: last flags and reducer tags are left open where unused.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/cel_arith*"
lint_off -rule PINCONNECTEMPTY -file "*/rtl/cel_mat*"
// Arithmetic and matrix bank: the set struct and descriptor are taken whole and used in part.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith*.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_load.sv" -match "*'desc_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_elem.sv" -match "*'const_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_mat.sv" -match "*'cfg_i'*"
// Barrett: only the low bits of the quotient estimate and the high bits of x mu are needed.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_barrett.sv" -match "*'quot_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_barrett.sv" -match "*'prod_sum'*"
// Constant routine: the top quotient and remainder bits are zero for every legal modulus.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_load.sv" -match "*'rem_*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_load.sv" -match "*'quot_*"
// Element pipeline: the multiplier operands leave the pipeline at the product stage.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_elem.sv" -match "*'meta4_q'*"
// Port A of a two-port macro only writes, so its read data is left open.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/prim/cel_sram_2p_tile.sv" -match "*A_DOUT*"
// Arithmetic: a one-slot build (LANES 16) drains slot 0 and leaves the slot select unread.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cel_arith_lane.sv" -match "*'drain_slot_i'*"
