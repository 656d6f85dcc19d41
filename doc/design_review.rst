Design review
=============

Before design work the plan was reviewed by engineers who had no part in it,
working concrete cases through it (operations meeting on the same state, full
queues, errors and resets in mid-operation) and recomputing its budgets. A
second review of the plan added cases R14 to R17. Each row gives the failing
case, its severity, the fix now in the specification or the reason for none,
and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A single g^x table serves four loadable sets. KEYGEN on set 0 after set 1 was loaded uses set 1's table, and a load during a job rewrites the table in mid-loop.
     - high
     - One g^x table pair per set, built at that set's load. A load touches only its own set.
     - ``arith_r1_l8`` (unit), ``top_r1_set_isolation``
   * - R2
     - After a set reload with a different k, the same seed_pk hits the matrix cache and s is built from the old V^T. A presign mixes two descriptors.
     - high
     - Each set has a generation count bumped at every load. The cache tag, slot binding and presign binding include it. Jobs are validated at start.
     - ``top_r2_reload``
   * - R3
     - The e' store holds exactly t x n elements, so e written there in phase 1 is overwritten.
     - high
     - e is held in flops in cel_mat.
     - ``arith_sign_l8`` (e held in flops, unit), ``top_r3_sign_large_r``
   * - R4
     - Reading v[i-1] from the e' store stalls the cmt_0 absorb about 49 cycles a round.
     - high
     - v is written into one of two flop buffers as the round is sampled.
     - ``arith_large_sign_l8`` (v into the free flop buffer, unit), ``top_r4_shake_busy_large_r``
   * - R5
     - The 85% SHAKE-busy target fails for large RSDP(G) and for n - k = 129 with one 128-column array.
     - high
     - Two groups of 16 columns per lane; for RSDP(G) half A computes e'_G W while half B computes u H^T.
     - ``arith_large_sign_l8`` (unit): back-to-back AR_COMMIT rounds at LANES = 8 take 179 cycles on large-g and 164 to 179 on large-r against 190 SHAKE cycles, stored responses in the second loop's stream order take 176 on both, and the test fails above 190; two groups per lane: ``arith_large_l8`` (unit); ``top_r5_shake_busy_large_g`` at the top level
   * - R6
     - Verify-after-sign checked a signature already in host memory, so an upset could publish (y, v) of a revealed round.
     - high
     - The path is written last, after the check accepts, from the on-chip seed tree. Round counters and reference-tree bits carry parity.
     - ``tree_parity``, ``tree_sign_faults`` (reference-tree upsets during the build, unit); ``top_r6_path_last`` (path order and the read-back of verify after sign), ``top_sign_reject`` (a signature changed in host memory is rejected by verify after sign)
   * - R7
     - A lifecycle change wiped only the slots; a running SIGN kept e and could switch seed source; a presign survived; slot policy was random after power-up.
     - high
     - A lifecycle change aborts the job with FAULT, discards the presign and zeroizes every slot. The seed source is latched at job start. Slot flags are reset flops and memories are swept after reset.
     - ``top_reset``, ``top_lifecycle`` (lifecycle change during a job and while idle), ``fault_lifecycle_sign``, ``fault_lifecycle_presign_idle``
   * - R8
     - An upset in a sequencer count leaves a unit waiting forever in a legal state.
     - high
     - Counters and scoreboard carry parity checked on use, and every wait on a unit has a watchdog.
     - ``fault_parity_board_*`` and ``fault_parity_round_*`` (a count or the round counter flipped through the simulator), ``fault_watchdog_*`` (a count raised with its parity, so only the watchdog can end the wait)
   * - R9
     - A SIGN with use-presign that ends in BUS_ERROR keeps the presign bound, so a retry gives two challenges on one commitment.
     - high
     - A SIGN with use-presign consumes the presign whatever its outcome.
     - ``top_r10_presign_parked`` (a second SIGN with use presign ends with NO_PRESIGN), ``top_r9_presign_consumed`` (after BUS_ERROR and after an abort)
   * - R10
     - Any VERIFY between PRESIGN and SIGN destroyed the presign, because Verify wrote the tree memories.
     - medium
     - Verify rebuilds leaves and the root depth first with stacks and its own registers, and touches neither tree memory nor the e' store.
     - ``tree_sign_small`` (Verify cases between the Sign-side build, the root and the path release, unit); ``top_r10_presign_parked``, ``top_presign_binding``
   * - R11
     - IMPORT_PK reads a buffer that the previous KEYGEN wrote while those writes are still unacknowledged.
     - medium
     - The completion write waits for every data write response of its job.
     - ``top_r11_cpl_order``, ``jobq_p4_ring`` (unit)
   * - R12
     - A reset with eight read bursts outstanding feeds old beats to the first descriptor fetch after reset.
     - medium
     - The AXI subordinate is reset with the block; firmware quiesces before a block-only reset; an unexpected RID, BID or RLAST is a bus error.
     - ``top_r12_reset_outstanding``, ``dma_protocol``, ``dma_stray_slice`` and ``jobq_p4_stray`` (unit)
   * - R13
     - The cache tag does not cover s, so two slots sharing seed_pk verify against a stale s; a Verify that stops early could leave the tag set over a half-expanded bank.
     - medium
     - The s row is loaded from the slot at every Verify, and the tag is set only when an expansion completes.
     - ``top_r13_shared_seed_pk``
   * - R14
     - A lost seed-tree write leaves a zero word with valid check bits, so seed[i] = 0; with chall2[i] = 0 Verify accepts, and cmt_1[i] reveals e'[i] and then e.
     - high
     - Seed-tree, Merkle and e' store words carry a written flag and address-covering check bits; reading an unwritten or misaddressed word is a fault.
     - ``tree_sign_faults`` (unwritten leaf, misdirected seed word, single and double errors in both tree memories, unit); ``arith_sign_l8`` (unwritten e' store words, and words copied between every pair of 16 rounds and between the words of a round, unit); ``fault_r14_seed_write_truncated`` and ``fault_r14_seed_write_fast`` (a seed-tree write undone through the simulator during SIGN with verify after sign, for the root, internal nodes and leaves on and off the path, each ending with FAULT)
   * - R15
     - Verify with the fast tree and t = 1024 must keep an open middle Merkle node while dig_cmt1 and dig_chall2 occupy both sponge contexts.
     - high
     - cel_shake has a third suspended context for the open middle node; the path never holds middle seeds.
     - ``shake_contexts`` (unit), ``top_verify_tiny_g_f128``, ``top_verify_small_r_f192``, ``top_verify_small_g_f256``
   * - R16
     - Aborting an unrelated VERIFY clears a parked presign's working memory but leaves it bound, so a later SIGN with use-presign runs on zeroed seeds.
     - high
     - Every job that ends with FAULT or ABORTED discards the presign binding before working memory is cleared.
     - ``fault_presign_discard_verify`` (a VERIFY of another slot ends in FAULT, then SIGN with use presign ends NO_PRESIGN), ``top_r16_presign_discard`` (PRESIGN on slot 3, a VERIFY on slot 5 aborted, then NO_PRESIGN and slot 3 still signs)
   * - R17
     - The post-reset sweep can erase a g^x table that firmware loaded right after reset, and every later signature is wrong while Sign and Verify on the engine agree.
     - high
     - A parameter-set load before the sweep has finished reports NOT_READY and changes nothing; a set is marked loaded only when its table is complete.
     - ``top_reset`` (load in the first cycle after reset)

The plan's later work, a second CROSS-ID path (PATHS = 2), was reviewed the
same way before it was built. Rows P1 to P5 are its cases, and rows P6 and P7
were found in the built RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - cel_arith applied each matrix row to the elements of both paths in consecutive cycles. In a VERIFY whose pair holds two unrevealed rounds the parser hands out resp0 of the first round whole before the second's, so the product waits for an element that never comes, and a pair with one product (odd t, one revealed round) has no partner.
     - high
     - Each product runs on its own in issue order with its path in the command. Results sit in one ring of four slots, claimed, completed and drained in issue order whatever their path, and the row rate stays one a cycle.
     - ``arith2_pairs_l8`` (unit: pairs of two unrevealed rounds, one product, t = 1, path 1 ahead); ``top_p1_unrevealed_pair``, ``top_p1_odd_t`` in both builds
   * - P2
     - One cmt_1 capture register in cel_tree, with no rule on which core writes it first. Core 1 runs ahead and its cmt_1 of the next pair lands before core 0's, so dig_cmt1 absorbs out of order or core 0 waits forever.
     - high
     - A cmt_1 register and a squeeze holding buffer of two digests at lambda 256 for each core. The capture, leaf and emit commands name the core, so the program fixes the round order. The paths are not locked together.
     - ``tree_paths2_small``, ``tree_paths2_fast`` and ``tree_paths2_sign_small`` (unit: core 1's digests of a pair arriving first); ``top_p2_path1_ahead`` (core 0's squeeze into the tree held in windows through the first loop)
   * - P3
     - VERIFY's 75% target fails with every ordered absorb and all tree hashing on core 0.
     - high
     - Verify's seed expansion (RebuildLeaves) runs on core 1 with both trees, and with the truncated tree so does its Merkle hashing (RecomputeRoot). The fast tree's leaf absorbs and root stay on core 0, where the tree's byte stream goes.
     - the VERIFY figures of ``make paths-figures``, which runs outside CI
   * - P4
     - An early INVALID stop of a VERIFY left path 1 mid-round, so the end-of-job wait never ends or the next VERIFY finds stale bytes in path 1's FIFOs.
     - medium
     - Every end of a job, INVALID included, stops and clears both paths with a quiet four-cycle abort before the result is offered, with no alarm and no slot clearing.
     - ``top_p4_malformed_back_to_back``; the ``top_end_*`` tests (malformed and changed VERIFYs, aborts in every phase of a SIGN and in the last cycles of a job, bus errors, random ends under changing bus timing, ends between a PRESIGN and its SIGN), in both builds
   * - P5
     - Large-g was budgeted on a 190-cycle SHAKE round. Each half of the array needs two products of 128 rows a pair, so the loops may be arithmetic-bound and core 0 under 85% busy.
     - high
     - Budgeted again from the measured one-path loops. LANES = 16 does not help, because a product takes one row a cycle at any LANES from 8 up (``arith2_large_pairs_l16``).
     - the large-g figures of ``make paths-figures``, which runs outside CI. They still miss the targets of both round loops and of core 0's busy share, which stay known issues
   * - P6
     - With the fast tree the Verify side's leaf absorbs run on core 0, and the sequencer holds back only core 1 for them. In the last pair of an odd t every word of round 2j + 1 was skipped, so nothing in the program kept the absorb of cmt_1[2j] from the tree behind a pending leaf. A leaf offered after core 0 had run out of sequencer work left core 0 waiting for the tree and the tree waiting for core 0, and the watchdog ended a valid VERIFY with FAULT.
     - high
     - The wait for the tree at the head of round 2j + 1's revealed branch is a path-0 word, which the last pair of an odd t does not skip. An assertion in cel_top checks that the tree never offers its own sponge command to a core that waits for the tree's stream or fast-forward beat.
     - ``top_p6_late_tree_leaf`` (leaf held away from core 0 in the last pair, fast tree, t = 5 and 9); ``top_p1_odd_t``
   * - P7
     - cel_tree's record of the cores of the running command was loaded only when a tree command started. An upset between jobs kept its check failing after the abort, so the jobs that followed ended with FAULT until a tree command happened to start.
     - medium
     - An abort returns the record to core 0 with a matching parity, and TR_CLEAR reloads it as every tree command does.
     - ``tree_paths2_hold`` (each register flipped while idle, then an abort or TR_CLEAR); ``fault_path1_tree_cores_idle``

The rules for upsets in orbit (corrected upsets, bounded waits, checked
addresses and a verdict that no single flop decides) and the row pairs of
the second path were reviewed the same way before they were built. Rows Q1
to Q5 are their cases.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A VERIFY whose digests differ reaches cel_jobq as INVALID. The record's first beat waits in the W slice while WREADY is low, one upset clears the status bit there, and the record reads OK. The same unchecked slice holds WSTRB, so a set strobe writes a byte below a buffer that starts at byte 3.
     - high
     - The tree's compare (formed twice) and the parser's malformed flag reach the sequencer as complementary pairs, and the sequencer takes them into its own pair. The job queue holds the status with its complement, and the record carries the complement in byte 0x06 for firmware. W data and strobes carry parity from where the DMA packs the beat, checked in both W slice entries while they hold a beat. A failed check gives zero strobes for the rest of the burst, PARITY and the FAULT rewrite of the record, and the next job starts only once the record has left the W channel.
     - ``fault_w_slice_status_verify``, ``fault_w_slice_strobe_verify`` (a record beat flipped while it waits with WREADY low), ``fault_w_slice_data_strobe_sign`` (strobe 0 set on the first beat of a signature at byte 3); the status complement is checked in every record of every top-level test and in ``jobq_*``; ``fault_verdict_*`` (one flip of each flop that holds the verdict of a VERIFY of a mutated, malformed or truncated signature, and of verify after sign)
   * - Q2
     - Idle engine; one upset turns a command valid pair from (0,1) to (1,1), or flips a scoreboard count or a context valid bit. The check only detects, so it was a fault outside a job: every slot was zeroized and the next VERIFY ended KEY_POLICY.
     - high
     - Between jobs the command registers and scoreboard are held at their idle values, the job state one bit from idle returns to it, and a parity flag of the SHAKE unit or the trees takes the abort with no job, which returns their control storage to idle. Each is counted in CORR_COUNT with no alarm. The job queue's copy pairs and coded state count their repairs while it holds no job, and the presign binding, each key slot's information and each parameter-set table entry are checked copy pairs. A presign binding that cannot be repaired discards only the presign, and outside a job only the key slots' checks and the lifecycle zeroize slots.
     - the ``corr_idle_*`` tests (each element flipped between jobs, keys and presign kept, CORR_COUNT one, the next SIGN on the presign and VERIFYs as the model says); ``fault_idle_valid``, ``fault_idle_lockstep``, ``fault_tree_flag_idle``, ``fault_count_start_verify``, ``fault_empty_guard_squeeze_full_sign``
   * - Q3
     - Large-g, LANES = 16, two paths: row pairs cut the rows to 64 cycles a product, but all n = 256 elements still pass the g^x tables at two a cycle (128 cycles), and large-r, with no W product, already measures 320 and 282 cycles a pair at LANES = 16. The first loop takes about 320 cycles a pair and core 0 is busy 82% of it, against 85%.
     - high
     - Four g^x lookups and four y sums a cycle at LANES = 16, with a second table pair per set, so a product takes the largest of its rows over two, n over four and n over the sampler's rate. Partly built: the W products take two rows a cycle (large-g 320 and 282 cycles a pair, from 328 and 330); the H^T products in pairs and the four lookups are not built.
     - ``arith_row_pairs_l16`` and ``make test-arith2_large_pairs_l16`` for what is built; ``make paths-figures`` measures large-g at LANES = 16 (core 0 busy 82.2% of the first loop on eb9c30d), and ``param_paths2.top_r5_shake_busy_large_g`` still fails
   * - Q4
     - Eight bursts are outstanding, the subordinate returns five and stops, the bus bound expires and the ring stops with three owed. Quiesce waits for no transfer outstanding and never reports idle, and if the DMA forgot the bursts, a recovered subordinate's late beats on the same ID are taken by the next job. One upset of an unchecked bound (to 0) stops the ring on a healthy bus.
     - high
     - Owed bursts are kept as abandoned, their IDs retired and their late responses dropped. Quiesce reports idle with abandoned transfers, and the block is reset only with its subordinate port. BUS_BOUND and ENT_BOUND hold three voting copies that repair one another, with a floor of 4,096 cycles, and the wait counts restart on a parity error.
     - ``dma_stall`` (unit: R, then W and B, stop mid-burst with bursts outstanding, late responses reach no client, reset and clean traffic); ``top_bus_stall_read`` and ``top_bus_stall_write`` (stall, quiesce, the joint reset and byte-exact jobs); ``top_trng_stop``; ``top_bound_regs``; ``fault_bound_toward_zero`` (a bound copy flipped toward zero is repaired and counted, the jobs byte-exact); ``fault_bus_wait_count_verify``
   * - Q5
     - One flip in a seed_sk word is corrected at every read but never rewritten. Years later a second flip in the same word gives a double error, the SIGN ends FAULT and the slot is zeroized. A g^x table word is rewritten only by a set load, and the count grows at every read of one flip.
     - medium
     - Not fixed in this revision: a corrected word is to be written back at once, and a scrubber is to walk the key slots, g^x tables, parameter-set table and cached matrix bank while no job runs, counting an upset once at its write-back.
     - none yet; listed in the README's known issues
