Formal proofs
=============

The formal proofs run SymbiYosys on small configurations of the units where
simulation is least likely to reach a fault: every saturating adder and clip
of the datapath (LLR scaling, the rate-recovery fold, the HARQ combine, the
minimum search and the APP update), the descriptor and completion paths of
the job front end, and the APP scoreboard of the decoder core. Each harness
in ``formal/`` instantiates the RTL, drives the unit's inputs as free
variables, constrains them with immediate assumptions and checks immediate
assertions. Yosys reads the harnesses and the RTL through ``read_slang``.
Every property also exists as concurrent SVA in a checker, and Verilator
runs the checkers in the unit tests, except the front-end checker
``formal/uln_formal_fe_jobs_chk.sv`` and the issue checker
``formal/uln_formal_core_issue_chk.sv``, which no simulation build binds.
The owner-hold property of ``formal_harq_lock_order`` has no concurrent
twin at all.

A proof labelled unbounded holds in every reachable state. A bounded proof
holds for every trace of the stated number of cycles from reset.

Results
-------

Every row is checked by ``make formal``, which writes the verdict and
wall-clock time of each task to its ``.result`` file. The times of the
front-end rows come from runs of their own tasks, two at a time, and the
other times from one ``make formal`` run. They are not renewed with every
change of the RTL and grow with the machine's load, so they give the order of
each proof's run time only. Sizes not listed are the module defaults.

.. list-table::
   :header-rows: 1
   :widths: 24 13 15 8 9 10 21

   * - Property
     - Module and proof
     - Size
     - Engine
     - Depth
     - Result
     - Concurrent twin
   * - Q is saturated to -255 to 255 and never takes the code -256
     - ``uln_cnu_min``, proof ``formal_cnu_min``
     - LANES 4, and LANES 1 with both latencies 3
     - abc pdr
     - unbounded
     - proved in 21 s
     - ``a_q_range`` in ``rtl/chk/uln_datapath_chk_cnu_min.sv``
   * - The stored minima satisfy min1' <= min2' <= 31 - offset
     - ``uln_cnu_min``
     - as above
     - abc pdr
     - unbounded
     - proved with the row above
     - ``a_res_minima`` in the same file
   * - APP is saturated to -255 to 255 and its hard decision is its sign bit
     - ``uln_cnu_upd``, proof ``formal_cnu_upd``
     - LANES 4, and LANES 1 with UPD_LATENCY 3
     - abc pdr
     - unbounded
     - proved in 2 s
     - ``a_app_range`` and ``a_hd`` in ``rtl/chk/uln_datapath_chk_cnu_upd.sv``
   * - A combined soft value written to the bank is within -127 to 127
     - ``uln_rr_accum``, proof ``formal_rr_accum``
     - LANES 4 and 1
     - abc pdr
     - unbounded
     - proved in 5 s
     - ``a_soft_range`` in ``formal/uln_formal_rr_accum_chk.sv``, bound
       by ``rtl/chk/uln_rr_accum_bind.sv``
   * - A HARQ combine of expanded stored value h and received value x
       gives sat(h + x, 127) in every lane that is neither filler nor
       outside the column, in formats 0, 1 and 2
     - ``uln_harq_pass``, proof ``formal_harq_pass``
     - LANES 4 and 1, format free per block
     - abc pdr
     - unbounded
     - proved in 56 s and 47 s
     - ``a_saturating_sum`` in ``rtl/chk/uln_harq_chk.sv``
   * - No bank write carries the code -128, no HARQ write-back lane carries
       the code -2^(W-1) of the block's format (the byte -128 in format 0),
       and the unused high bits of a column's last byte are written as zero
     - as above
     - as above
     - abc pdr
     - unbounded
     - proved with the row above
     - ``a_bank_range``, ``a_harq_range`` and ``a_harq_unused_zero`` in the
       same file
   * - The lane masks of the pass stages match their column's lane count,
       sums past the last lane are zero, and every write-back entry meets
       the two rows above
     - as above
     - as above
     - abc pdr
     - unbounded
     - proved with the rows above
     - ``a_stage1_lanes``, ``a_stage2_lanes``, ``a_stage3_tail`` and
       ``a_entry_rules`` in the same file, where ``a_entry_rules`` checks each
       entry as it is written, while the proof checks every valid entry
   * - The HARQ rows above, with two beats of stored bytes per column
     - ``uln_harq_pass``, proof ``formal_harq_pass_beats``
     - LANES 66, format 0
     - abc pdr
     - unbounded
     - proved in 1,993 s
     - as above
   * - An input byte of -128 is read with magnitude 127, every other byte
       with its own magnitude
     - ``uln_llr_scale``, proof ``formal_llr_scale``
     - 64 LLRs a beat, CSI on or off
     - smtbmc yices
     - unbounded, induction at depth 4
     - proved in 43 s
     - ``a_scale_magnitude`` in ``rtl/chk/uln_llr_scale_chk.sv``
   * - The stage-two product v is rounded to (v + 2^13) >> 14 and clipped to
       31, and the channel LLR is that magnitude with the input's sign and
       never the code -32
     - as above
     - as above
     - smtbmc yices
     - unbounded, induction at depth 4
     - proved with the row above
     - ``a_scale_clip``, ``a_scale_sign`` and ``a_scale_range`` in the same
       file
   * - No column is issued while a write of that column is in flight, unless
       the write arrives in the same cycle, and an APP read delivers the
       latest value of its column
     - ``uln_core_issue``, proof ``formal_core_issue``
     - LANES 4 and 1, 4 columns
     - abc pdr
     - unbounded
     - proved in 6 s
     - ``a_no_read_in_flight`` and ``a_read_latest`` in
       ``formal/uln_formal_core_issue_chk.sv``
   * - CONS and SEQ of a ring advance exactly once per descriptor copied into
       a slot
     - ``uln_job_fe`` (arbiter, ring fetch and job table), proof ``formal_fe_cons``
     - JOB_SLOTS 2, two rings of 2 or 3 entries
     - abc pdr
     - unbounded
     - proved in 12 s
     - ``a_cons_per_copy`` in ``formal/uln_formal_fe_jobs_chk.sv``
   * - A descriptor is copied only into a slot that holds no job
     - as above, proof ``formal_fe_slot``
     - as above
     - abc pdr
     - unbounded
     - proved in 131 s
     - ``a_copy_into_free_slot``
   * - A descriptor is copied only while its ring holds a posted entry
     - as above, proof ``formal_fe_posted``
     - as above
     - smtbmc yices
     - 24 cycles
     - holds to 24 cycles, 296 s
     - ``a_copy_posted``
   * - The descriptor copied as entry i of ring q is the one read from that
       entry
     - as above, proof ``formal_fe_entry``
     - as above
     - smtbmc yices
     - 20 cycles
     - holds to 20 cycles, 59 s
     - ``a_copy_entry``
   * - A slot is reserved only from the free list, at most once in three
       cycles, and is copied into or given back only by its own fetch
     - as above, proof ``formal_fe_handoff``
     - as above
     - abc pdr
     - unbounded
     - proved in 284 s
     - ``a_reserve_free`` and ``a_fetch_reserved``
   * - Every job in a slot gets one completion record, committed outside an
       abort decision, and its slot is freed only by that record's write
       response, in issue order
     - ``uln_job_fe`` (job table and completion writer), proof ``formal_fe_owner``
     - JOB_SLOTS 2, completion ring of 2 or 3 records
     - abc pdr
     - unbounded
     - proved in 24 s
     - ``a_record_owner`` and ``a_free_in_order``
   * - CPL_PROD advances exactly once per successful record write response,
       and each record goes to the next ring entry and never over one that
       software has not consumed
     - as above, proof ``formal_fe_ring``
     - as above
     - abc pdr
     - unbounded
     - proved in 17 s
     - ``a_prod_per_response``, ``a_record_address`` and ``a_record_room``
   * - A record names the queue, ring index and sequence number of the job in
       its slot
     - as above, proof ``formal_fe_content``
     - as above
     - abc pdr
     - unbounded
     - proved in 102 s
     - ``a_record_names_job``
   * - A record that is due is committed within 4 cycles while the ring has
       room, the write engine is ready and no abort is being decided
     - as above, proof ``formal_fe_progress``
     - as above
     - smtbmc yices
     - 28 cycles
     - holds to 28 cycles, 60 s
     - ``a_record_progress``
   * - A bus kill that lands while an abort of its slot is being decided,
       before the last decision cycle, gives way to that abort, so the
       record is committed with the bus-error flag clear. Every other bus
       kill keeps the flag to the commit, and an abort kill and a bus kill
       in one cycle leave it clear
     - as above, proof ``formal_fe_overrule``
     - as above
     - abc pdr
     - unbounded
     - proved in 111 to 132 s
     - ``a_abort_over_bus_kill``, ``a_bus_kill_kept`` and
       ``a_abort_same_cycle_wins`` in ``rtl/chk/uln_fe_chk.sv``
   * - A HARQ process is never combined by two jobs at once, no combining
       job is dispatched on a process in the invalid-process table, no
       process is entered in the table twice, and the commit of a HARQ job
       that a later killed job of its process has committed ahead of leaves
       the process in the table unless a register clear names it
     - ``uln_harq_lock``, ``uln_job_table``, proof ``formal_harq_lock``
     - JOB_SLOTS 2, 2 table entries, 2-bit process numbers
     - abc pdr
     - unbounded
     - proved in 33 to 57 s
     - ``a_harq_one_job``, ``a_harq_one_owner`` and ``a_harq_entry_once`` in
       ``rtl/chk/uln_fe_chk.sv``, ``a_harq_overtaken_keeps_entry`` in
       ``rtl/chk/uln_harq_hold_chk.sv``
   * - A waiting HARQ job held by the owner bit of a dispatched job of its
       process is also held by its earlier-job set
     - as above, proof ``formal_harq_lock_order``
     - JOB_SLOTS 3, 2 table entries, 2-bit process numbers
     - abc pdr
     - unbounded
     - proved in 169 s
     - owner-hold assertion in ``formal/uln_formal_harq_lock.sv``, no
       simulation twin
   * - A waiting HARQ job can be held by the owner bit of a job aborted
       while pending that was copied after it, with its earlier-job set
       empty (cover)
     - as above, proof ``formal_harq_lock_hold``
     - as above
     - smtbmc yices
     - 12 cycles
     - reached at step 10 or 11 for every slot, 16 s
     - cover in ``formal/uln_formal_harq_lock.sv``
   * - With RETRY jobs refused by a build without retry among the HARQ jobs,
       the properties of ``formal_harq_lock`` hold, and a refused job
       owns no process, is in no same-process or earlier-job set, is never
       turned away as HARQ invalid and enters nothing in the table
     - as above, proof ``formal_harq_lock_refused``
     - JOB_SLOTS 2, 2 table entries, 2-bit process numbers, ``RETRY_EN`` 0
     - abc pdr
     - unbounded
     - proved in 19 to 26 s
     - ``a_refused_allowed``, ``a_refused_not_held`` and
       ``a_refused_no_entry`` in ``rtl/chk/uln_harq_hold_chk.sv``

The front-end properties without a listed twin file are in
``formal/uln_formal_fe_jobs_chk.sv``.

Harness assumptions
-------------------

Every harness starts in reset for one cycle. The datapath harnesses leave
all data inputs free, including the bank read data of ``uln_rr_accum``, so
their results hold whatever the neighbouring units deliver. The minimum
search is fed whole layers (a first edge starts each layer) with one offset
per layer.

The HARQ pass harness also leaves the stored bytes, the write engine's ready
signals and kill free. Its combine check compares each lane of the combine
stage with sat(h + x, 127) computed at full width from that stage's own
operands, so it proves the saturation and not the choice of operands (h = 0
on a first transmission, x = 0 in a column not written). The ``harq_unit``
test compares the combined values with the model. From 65 lanes a column
takes two beats of stored bytes in format 0, which ``formal_harq_pass_beats``
covers. That task keeps format 0, because 66 lanes of 6-bit or 4-bit codes
fill one beat and a free format took it past 30 minutes. Even so it takes
about half an hour of processor time, so its limit is twice the long limit
of the other proofs. Two-beat
columns in formats 1 and 2 (from 86 and 129 lanes) are therefore covered by
simulation only, in ``harq_unit`` at Zc 64 and 384 and in the top-level
companding tests. The task runs under the ``formal`` target only because of
its run time.

The scaling harness leaves the LLR and CSI bytes, the block context and the
output ready free. It keeps its own copy of three stages, each loaded on the
same advance as the pipeline: the magnitude of every input byte, the rounded
and clipped stage-two product, and that value with the input's sign. Yosys
cuts both multipliers to free values before the proof, so the clip and the
sign are proved for every product the stage can hold, and the products
themselves are not proved. They cannot wrap, because 127 x 4,095 is below
2^19 and 127 x 4,095 x 255 is below 2^27, the widths of the two product
registers. The ``rr_unit`` test compares the scaled LLRs, with and without
CSI, with the model. Induction closes at step 2 and the base case runs to
depth 4. A fault that shows only after step 4 therefore ends the proof as a
failed induction without a trace, which fails the test, and the trace is
found by running the proof at depth 8.

The issue harness connects an APP memory built from ``uln_ram_1r1w`` and
models the pipeline behind the issue as free writes. A write may come only
for a column with a read in flight, in any order and after any delay, and a
flush discards the reads in flight. The core must therefore write only
columns with a read in flight and never deliver a write after the flush for a
read issued before it. ``a_pending_write`` and ``a_clean_scoreboard`` in
``rtl/chk/uln_core_chk.sv`` check these conditions in simulation.

The front end is proved in two parts that share ``uln_job_table``. Both
harnesses instantiate ``uln_job_fe``, and the proof script cuts units out of
it with ``connect -set``, which drives their output nets from the harness nets
of the same names. ``uln_formal_fe_fetch`` keeps the arbiter, the ring fetch
and the job table, and stands in for the completion writer.
``uln_formal_fe_records`` keeps the job table and the completion writer, and
stands in for the fetch. Both stand in for the register file and for a HARQ
lock that holds no job, so the HARQ rules are left to ``formal_harq_lock``.
The wiring between the kept units is therefore that of ``uln_job_fe``. After
the cut, each script fails when a cell of a cut unit is left in the model,
which happens when ``uln_job_fe`` routes an output of a cut unit that the
script does not list into the checked logic. The bookkeeping that the
assertions compare with is in ``formal/uln_formal_fe_model.sv``, which the two
harnesses and the front-end checker share. Each part assumes of the other what
the other proves (the hand-off and record-owner rows above). Neither part's
outputs depend on the other's outputs in the same cycle, so the two proofs
together cover the joined units. In both parts the read and write engines
answer only requests that are outstanding, in order. Software posts one
descriptor at a time into a ring that is not full, holds PROD at zero while
the ring is disabled, and consumes records only up to CPL_PROD. Ring sizes and
the completion ring size are fixed for the whole trace. A job returns from the
pipeline only after it was dispatched, and an abort is written only while no
other abort is being decided. A record is due when its job has come back from
the pipeline, or was killed before the pipeline took it, and its slot is not
busy. The fetch harness returns each descriptor with its read address in the
TAG field and zero elsewhere, which lets the entry check follow the data. The
concurrent checker pairs each read response with its request address instead.

When the proofs were first written, each was run once against a copy of the
RTL with one fault seeded in the checked logic, and failed there. That was
not done for ``formal_harq_lock_order``. After the front-end harnesses were
rebuilt around ``uln_job_fe``, only two of their proofs were run against a
fault again. ``formal_fe_cons`` fails when SEQ keeps its value at a copy, and
``formal_fe_ring`` fails when CPL_PROD also advances on an error response.
``formal_fe_overrule`` fails on a job table that keeps the bus-error flag of
a bus kill landing during the decision, and on one that clears it for every
slot an abort kills.
``formal_harq_lock_refused`` fails when ``uln_harq_lock`` counts a job with
RETRY set as a HARQ job in a build without retry. ``formal_harq_lock``
fails after 15 s when a first transmission's commit removes its process
behind a later job of the process that was killed first. No make target repeats
these runs. ``formal_harq_pass`` fails on a plain 8-bit add in place of the
saturating combine, and on ``sat_add_soft`` clamping negative sums at
-128 instead of -127. With the formats, its LANES 4 task also fails with
no saturation in the combine, with a lane mask one lane too long, and with
an unused high bit set in a column's last byte. ``formal_llr_scale`` fails with a trace on -128 read
as magnitude 0. On a clip that lets 32 through and on a negative LLR built
from a magnitude with its top bit set, it ends as a failed induction at
depth 4 and fails with a trace at depth 8.

Descriptor fetch after an error response
----------------------------------------

The entry and posted checks cover a fetch that is granted in the cycle an
error response of the same ring is taken. Ring 1 holds two posted
descriptors, the fetch of entry 0 returns an error, and in that cycle the
arbiter grants the fetch of entry 1. A ring fetch that counts the second
fetch as in flight only from the next cycle does not drop its response, and
copies entry 1 as entry 0. Once FETCH_ERROR is clear the ring fetches from
CONS again, so entry 1 runs twice and entry 0 never runs, and a later copy
can be made from a ring in which CONS equals PROD. On such a ring fetch the
entry check fails after 13 cycles and the posted check after 22, which sets
their depths to 20 and 24 cycles. ``uln_ring_fetch`` sets ``drop`` for a
grant in that cycle, and both checks hold to those depths. Neither check
closes under pdr within 20 minutes, so both are bounded.

Running
-------

``make formal`` runs every task of every proof side by side, the long
proofs first, and fails when any task fails, errors, times out, ends
undecided, has no proof file or leaves no verdict. CI runs it. Every proof
except ``formal_fe_content``, ``formal_fe_posted``, ``formal_fe_overrule``,
``formal_harq_pass_beats``, ``formal_harq_lock_order``,
``formal_harq_lock_hold`` and ``formal_harq_lock_refused`` is also a test of
``make test`` with a limit of two minutes a task, run as ``make
run-formal_cnu_min`` for example. Those seven run under the ``formal`` target
only, with a limit of 30 minutes a task, because their run times pass two
minutes or, for the refused-job proof, vary with load as the lock proof
below does. ``formal_harq_lock``, ``formal_fe_slot`` and
``formal_fe_handoff`` are tests with a limit of 30 minutes, as explained
below. A limit is processor
time of each solver process, and a task also stops after four times its
limit in wall-clock time, but not before an hour. The wall-clock margin is
that wide because a solver gets about a quarter of a processor while the
whole CI command runs on 8 processors. Results and logs go to ``$(BUILD)/formal/``, one
verdict line a task in its ``.result`` file, and the trace of a failed proof
is written to its folder as a VCD file.

Front-end run time
------------------

``formal_fe_slot`` and ``formal_fe_handoff`` run pdr on the fetch part of
``uln_job_fe``. Their run times depend on the order in which the flip-flops
reach pdr, and that order changes with the names of nets in the harness. On
models of the same size that differed only in such names, the slot check took
from 34 s to 172 s and the hand-off check from 57 s to 284 s, so both tests
have the 30-minute limit of the long proofs.

HARQ lock run time
------------------

``formal_harq_lock`` runs pdr on the lock and the job table with JOB_SLOTS 2,
2 table entries and 2-bit process numbers. Its pdr run time varies by an
order of magnitude between identical runs and grows with the machine's
load, so a two-minute limit would fail it more often than not. Its test
therefore has the 30-minute limit of the long proofs. The proof keeps its
size and engine, because pdr does not close reliably on 1-bit process
numbers, k-induction with smtbmc yices ends undecided, and its first three
properties proved one at a time took no less time than the three together.

``formal_harq_lock_order`` and ``formal_harq_lock_hold`` show why the owner
bits stay in ``uln_harq_lock`` next to the earlier-job sets. The owner bits of dispatched jobs are implied,
but the owner bit of a job aborted while pending is not, because that job
may have been copied after the job it holds. That needs a third slot, one
for a dispatched job that the pipeline has not accepted, so JOB_SLOTS 2
cannot reach it and both rows run with 3 slots. The order proof takes about
three minutes and runs under the ``formal`` target only, as does the cover.
``harq_lock_meet`` checks the same case in simulation.
