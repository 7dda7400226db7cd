Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. Each finding below
was shown with a concrete failing case. The last column names the test or
run that covers the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - A bus error on one LLR burst of block 1 of a three-block job stops its reads, its bank never fills, and every job behind it in the in-order input path hangs. Abort and a write error while the concatenator holds the job's block 0 do the same.
     - high
     - A kill flushes the job through every in-order stage. Reads always deliver the requested byte count, banks are released undecoded, a core stops at a layer boundary, the concatenator frees results unwritten, and the completion follows once every stage has passed the job-end token.
     - ``tb_bus_error_job`` (single-block jobs, kill to completion 33 to 171 cycles, bounded at 50,000), ``tb_abort``, ``tb_kill_multiblock`` (block 1 of a job of three or more blocks, later jobs complete and match the model), ``tb_r1_concat_hold`` (SLVERR on block 0's first payload write, and an abort, while block 1's LLR read is held, so the concatenator holds block 0), ``seg_chain_unit`` (kills at five stages)
   * - R2
     - A first transmission on process 5 is aborted halfway through its write-back while a combining job on process 5 waits. The combining job is dispatched on release and mixes two transport blocks.
     - high
     - Invalid-process table in the HARQ lock. A combining job on an entered process completes as HARQ invalid.
     - ``tb_harq_abort`` (abort while write-back is held open with a combining job queued behind it, which completes HARQ invalid, then a clearing first transmission), ``tb_harq_inv_full``, ``tb_harq_pending_abort``, ``tb_harq_pending_abort_behind``, ``tb_harq_pending_abort_held`` and ``tb_harq_pending_abort_sequence`` (a HARQ job aborted while pending holds its process until its record, so a combining job behind it completes HARQ invalid), ``tb_spec_abort_finished`` and ``tb_harq_kill_window`` (a holder aborted after its last response and before its record, with a combining job or a first transmission queued), ``uln_harq_hold_chk`` in every top-level test, ``fe_unit``, ``formal_harq_lock``
   * - R3
     - Reset falls after 20 of 64 W beats. The interconnect waits for 44 beats and stale responses return under reused IDs after reset.
     - high
     - ``rst_n`` is the ARESETn of all three AXI interfaces and the interconnect is reset with it. Quiesce drains the block before a planned reset.
     - ``tb_quiesce_reset``, ``tb_reset_traffic`` (memory model reset with the block, access in the first cycle after reset), ``dma_unit`` and ``rr_unit`` (reset in mid-traffic)
   * - R4
     - BG2, A = 24, Zc = 7, QPSK, E = 3,200, with +31 on stream 0 and -31 on stream 1. The standard's pass order gives -28 and a per-window order gives 0.
     - medium
     - Accumulation in 64-symbol windows counted from the block's first symbol, streams in ascending order, saturating after each add. The model follows the same order.
     - ``rr_unit`` (repetition with mixed signs, hand-worked window-order cases), ``tb_corner_repetition``, ``model_check`` (literal implementation of the order)
   * - R5
     - Of two aborts for unfetched entries of one queue, one is lost, or the register write stalls and deadlocks on a full completion ring.
     - medium
     - A four-entry pending-abort table consumed at fetch. An abort that finds it full, or comes after the completion write is issued, is refused with a visible status.
     - ``tb_abort``, ``tb_abort_race``, ``tb_r5_cpl_full_aborts`` (every slot taken and the completion ring full, aborts answered while slot jobs run and once they all wait, table full), ``fe_unit`` (full table, commit point)
   * - R6
     - At pi/2-BPSK, BG1, Zc 384, runs hit one column on consecutive cycles and the second read sees stale data. With repetition the second run adds onto the previous block's contents.
     - high
     - 64-symbol windows and one run per cycle. The first write of a column replaces it with zero outside the run, and back-to-back writes of one column are forwarded.
     - ``rr_unit`` (Qm 1 at Zc 384, QPSK repetition with E = 2(Ncb - F), forwarding paths hit about 6,000 times, reached as cover points ``c_forward_write`` and ``c_forward_prior``), ``tb_large`` (Qm 1 at Zc 384, although no top-level vector has QPSK repetition at Zc 384)
   * - R7
     - The stop decision for layer L is registered after the next, shorter layer has written, and squashed reads leave scoreboard bits set, so the unload stalls.
     - high
     - The stop decision takes effect before any write of the next layer, and a squash clears scoreboard bits, Q buffer slots and latched results.
     - ``core_lanes32`` (stop before a shorter layer, then the next block and retry), ``tb_corner_early_term``, ``tb_corner_retry``, ``tb_r7_stop_retry`` (a block that stops before a shorter layer with its CRC failing, retried on the same core, with later blocks on both cores)
   * - R8
     - With a single latched result and a plain Q FIFO the layer turnaround gives about 3,370 cycles per block, over the 3,369-cycle limit.
     - high
     - Addressed Q buffer with generated write orders, offset inside the minimum search, a latched-result queue, and a generator that predicts cycles.
     - ``core_bg1_z384`` (2,952 cycles measured against 2,952 predicted), ``tb_throughput``
   * - R9
     - BG2, A = 104 leaves codeword columns 6 to 9 all filler. No run writes them, so known zero bits decode as erasures.
     - high
     - Filler positions are forced to +127 on every channel-bank read by a lane compare with K' and K.
     - ``datapath_chan``, ``tb_corner_filler``, ``tb_large``
   * - R10
     - At drain time only Q and the new value exist, so "no hard decision changed" cannot be formed.
     - medium
     - Each Q buffer slot carries the read-time hard decision.
     - ``core_lanes32``, ``tb_corner_early_term`` (iteration counts against the model)
   * - R11
     - At 32 LLRs per cycle one bank fills within half a block time only up to E of about 34,000, and a CSI byte per LLR needs 85 bytes per cycle.
     - medium
     - 64 LLRs per cycle through the input path and one CSI byte per modulation symbol in its own buffer.
     - ``tb_fill_harq`` (mean interval between banks at most 1,476 cycles, half a block time, at E = 64,000 and 25,344), ``rr_unit`` (fill time 449 cycles at E = 25,344 and 1,153 at E = 64,000, measured without a bound), ``tb_corner_csi``
   * - R12
     - A first transmission on a process that holds an older transport block fails its first LLR read before any HARQ write. The process is not marked invalid and a later combining job adds the old soft bits.
     - high
     - Any HARQ job that ends without a successful response to every HARQ write enters its process in the invalid-process table, even with no write issued. A first transmission clears an entry only when it completes with every write successful.
     - ``tb_harq_inv_full`` (LLR read errors before any HARQ write enter the process), ``tb_harq_abort`` (abort while the LLRs are read, then a combining job completes HARQ invalid), ``tb_harq_bus_error``, ``fe_unit``
   * - R13
     - An abort names queue 2, index 5. The job there has just completed and software has posted a new job at index 5, so the abort becomes pending and kills the new job.
     - medium
     - Aborts, slots and pending entries name jobs by a 16-bit per-queue sequence number instead of the ring index. An abort for a consumed number in no slot is refused.
     - ``tb_r13_reuse`` (the ring index of a completed job reused, the abort refused and the new job decoded), ``tb_r13_old_in_slot``, ``tb_seq_wrap``, ``fe_unit``, ``tb_abort``
   * - R14
     - With RV0 covering columns 2 to 26, the rule "parity column below the highest received column" skips layer 4 and loses a received parity column. With a full buffer layer 45 never runs.
     - medium
     - Layers 0 to 3 always run, and an extension layer runs when its parity column is at or below the highest column with channel information.
     - ``core_lanes32``, ``tb_cases`` (vectors whose highest received column is below the last parity column match the model bit for bit), ``core_bg1_z384`` (a BG1 block with column 67 received, whose cycle count must equal the prediction for all 46 layers)

Companding review
-----------------

The soft-buffer formats of HARQ_FORMAT were reviewed in the same way before
their design work, from the requirements and the plan for companding alone.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - C1
     - BG1, Zc 384, C = 1. A first transmission writes the process in format 0, byte k holding position k. A combining job in format 2 reads codeword column 2 as 192 bytes, takes two positions from each byte, and reads its column 3 from the bytes of the writer's positions 192 to 383. It decodes from those values, writes them back over the history and completes with an ordinary status.
     - medium
     - The format is a register beside HARQ_STRIDE instead of a descriptor field. It is sampled at dispatch and changed only while no HARQ job is pending or in a slot, and every process starts again with a first transmission after a change. A combining job on a buffer of another format is still not detected, and the interface chapter says so.
     - ``tb_compand_format_change`` (changes under the rule, each followed by first and combining transmissions in the new format, against the model)
   * - C2
     - The 4-bit pattern 1000 and the 6-bit pattern 100000 lie outside the symmetric code range. No curve can give compress(expand(c)) = c for them, and the RTL and the model could read bytes that the format never wrote differently. The release 1.0 check that no write-back byte is -128 also fails on correct 6-bit data, because lane 0 at 0 and lane 1 at +2 pack byte 0 as 0x80.
     - low
     - Codes are symmetric. The pattern -2^(W-1) is never written and expands to the top negative value, and the write-back range check works per lane in the block's format.
     - ``compand_unit`` and ``model_compand`` (every code and every value of both curves against the model), ``tb_compand_unused`` (a combining job over a buffer holding the pattern)
   * - C3
     - Blocks start on 64-byte lines. In format 1 at Zc 64 the 48-byte columns at offsets 0, 48, 96 and 144 span 1, 2, 2 and 1 bus beats, so four columns take 6 beats against 4 in format 0, and a companded column is not always fewer beats.
     - low
     - The claim of fewer beats was withdrawn. The pass is measured in bus beats per block at Zc 384 in every format and at Zc 64 in format 1.
     - ``tb_compand_beats``
   * - C4
     - ``tb_backpressure`` sets reserved descriptor bits at random on half its jobs, HARQ first transmissions included. A format field in the descriptor would turn about one job in eight into a descriptor error and others into companded jobs.
     - low
     - None needed. The format is a register (C1), and no descriptor bit changes meaning.
     - ``tb_backpressure`` (random reserved bits, every job against the model)
