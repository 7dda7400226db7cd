Test plan
=========

The top-level testbench drives ``uln_top`` through its ports alone. An
AXI4-Lite driver programs the registers, a ring driver places descriptors and
job buffers in a sparse memory, and an AXI4 memory model on each master serves
the bursts. Every completion record is read back from memory and compared
with the bit-true model's vector for that job. Descriptors and completion
records are packed and unpacked by a DPI-C file that includes
``include/uln_regs.h``, so the testbench uses the header's offsets, fields and
reset values and cannot drift from them.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Function
   * - top
     - ``dv/tb/uln_tb_top.sv``
     - clock, DUT, memory models, cycle watchdog, test selection by ``+test=``
   * - memory model
     - ``dv/tb/uln_tb_axi_mem.sv``, ``uln_tb_mem.svh``
     - AXI4 slave over a sparse byte memory, one per master
   * - register driver
     - ``dv/tb/uln_tb_axil.svh``
     - AXI4-Lite accesses with random phase order, reset with an access in the first cycle after it
   * - vectors and jobs
     - ``dv/tb/uln_tb_job.svh``
     - vector file reader, job placement and expected results
   * - environment
     - ``dv/tb/uln_tb_env.svh``
     - rings, descriptor posting, completion service, result checks
   * - tests
     - ``dv/tb/uln_tb_tests*.svh``
     - the test sequences below
   * - protocol checkers
     - ``dv/tb/uln_tb_axi_chk.sv``, ``uln_tb_axil_chk.sv``, ``uln_tb_bind.sv``
     - concurrent SVA bound on the three AXI ports of ``uln_top``
   * - DPI-C
     - ``dv/tb/uln_tb_dpi.c``
     - header constants, descriptor packing, record unpacking, vector parsing,
       lifting sizes and segmentation
   * - probe
     - ``dv/tb/uln_tb_design_probe.sv``
     - every read of design state through the hierarchy (see Probe below)

The memory model accepts each channel with a programmable ready
probability and returns each burst after a random latency. Bursts of one ID
return in order, bursts of different IDs return in any order, and read beats
of different IDs interleave. An error rule selects bursts by direction,
address range, ID and burst count and answers them with SLVERR or DECERR on
every beat. A burst with an error response does not write memory. The model
resets its ports with ``rst_n`` and keeps the memory contents. Unwritten
memory reads as an address-dependent pattern.

A hold takes the first burst of a direction, ID and address range and keeps
its response back until the test releases it. A held read is ready from its
address handshake and a held write once its last data beat is in. A released
burst is answered at the cycle the test names, ahead of every other burst
and regardless of the valid probability, and a held read goes out one beat
per cycle with OKAY on every beat but one, the last unless the test names
another, which carries the hold's response. Two holds released as a pair place the write response and the
read's last beat a chosen number of cycles apart, so an error on each can
be brought to the data master in one cycle. The model also keeps the cycle
in which each write address is first presented, before it is accepted.

Buffers of each job are placed at random byte alignment in their own 64-byte
lines, starting just below the 8 GB boundary so that addresses carry into
the high word. Ring and completion ring bases are aligned as their registers
require. Unused CSI and report addresses of a descriptor point at a guarded
region. A test can instead place any ring, completion ring or job buffer at an
address of its own. A placement that would reach past the 48-bit address space
stops the test, because the specification does not say what the design does
there. The pattern of unwritten memory depends on every bit of the line
address.

Checks on every test
--------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - completion match
     - each record names an outstanding job by queue and sequence number, exactly once
   * - record fields
     - ring index, tag, and words 6 and 7 zero (CYCLES is not compared)
   * - decoded job
     - STATUS, BLOCKS, BLOCKS_FAILED, TB_CRC_OK, RETRY_USED, HARQ_INVALID, ITER_MAX and ITER_TOTAL equal the vector, and every payload byte and report word equals the vector
   * - job that did not decode
     - expected status, BLOCKS either 0 or C (exactly C after a bus error), and BLOCKS_FAILED, TB_CRC_OK, ITER_MAX, ITER_TOTAL and HARQ_INVALID zero
   * - build status
     - a vector asking for a feature left out of the build, or for Zc above ``LANES``, is expected to complete unsupported or with a descriptor error, following the validation order
   * - write strobes
     - every strobed byte lies in an output buffer of a job in flight or in the completion ring
   * - untouched buffers
     - no burst reaches a line of a job that transfers no data, or of a job after its completion was read
   * - HARQ master
     - no burst on the HARQ master when ``HARQ_EN`` is 0
   * - HARQ soft buffer
     - every line of a HARQ burst lies in a soft block of a HARQ job that holds its process or waits for it, judged as described below (block r of process p is D bytes at HARQ_BASE + p HARQ_STRIDE + r S, in the format of its job), every strobed byte lies inside such a block, and once the record of a job with an ``exp_harq`` vector is read every soft byte of its process equals the model's, as does every byte of its process's HARQ_STRIDE when the vector has ``exp_harq_image`` lines
   * - register responses
     - every AXI4-Lite response is OKAY
   * - watchdog
     - the test ends within its cycle limit (``+cycles=``, 3,000,000 by default)
   * - layouts
     - at start, a descriptor packed through the header equals ``uln_desc_t`` of the shared package, and a ``uln_cpl_t`` record unpacks to the same fields through the header

A HARQ job holds its process from dispatch to the issue of its record.
Neither point is visible at the ports, so the testbench bounds both by port
events. Dispatch comes after the read response of the job's descriptor. The
issue comes after the last response of any burst of the job, and before the
first cycle in which the address of its record write is presented on the
data master. That address can trail the issue by any number of cycles when
another write address ahead of it is not accepted.

A HARQ job's soft blocks become live with its descriptor's read response
when no earlier job on the process is waiting for its record, and otherwise
the job is queued. A burst that reaches the blocks of a queued job is judged
when the holder's record is written to the completion ring. Jobs of one
process share the lines of their blocks, so a burst on a line that the
holder's blocks cover as well may be the holder's own. Such a burst is
passed if it comes no later than the holder's last response. A burst on a
line outside the holder's blocks fails the test if it comes that early. A
burst of either kind accepted between the holder's last response and its
record address is counted as inside the window that the ports cannot
resolve. Soft-buffer responses count towards the holder's last response only
while no job waits behind it. A queued job that completes without becoming
the holder, such as one aborted while it waits, must have reached no line
outside the holder's blocks. When no job is queued behind it, a holder whose
blocks see a burst at or after its own record's address fails the test.

The check never fails a correct design, because every burst it rejects was
accepted before a port event that precedes the issue. It can miss a later
job that starts on its process too early, because on shared lines its
bursts cannot be told from the holder's. The order of two jobs on one
process is checked instead by ``tb_harq_lock`` (the later job's first read
after every write of the earlier one has its response and every line was
written) and by the soft-buffer comparison with the model after each job. A
design that released the process between the holder's last response and the
issue changes no data, because every write of the holder already has its
response, and it differs from the specification only when the holder is
killed inside the window, where the later job must complete HARQ invalid.
``tb_spec_abort_finished`` and ``tb_harq_kill_window`` abort a holder
there. The window itself is reached by ``tb_harq_record_window``.

Because the ports cannot place the issue, the rule is also checked inside
the front end by ``uln_harq_hold_chk``, which is bound to ``uln_job_fe`` and
runs in every top-level test and in ``fe_unit``. It follows each slot from
the copy of its job through the dispatch handshake to the record's commit at
``uln_harq_lock`` or the record's request on the completion write client,
whichever comes first. The commit is registered, so the request follows it
in the next cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_harq_dispatch_free``
     - a HARQ job is dispatched only while no other job holds its process. A job aborted while pending holds it from its copy, against every other job of the process that has not been dispatched.
   * - ``a_harq_allow_free``
     - ``dispatch_allow`` of a waiting HARQ job stays low while another dispatched job holds its process
   * - ``a_harq_copy_order``
     - a HARQ job is dispatched only after every job of its process copied before it has committed its record
   * - ``a_harq_commit_request``
     - every commit that the lock sees is followed in the next cycle by the record request of the same slot
   * - ``a_refused_allowed``, ``a_refused_not_held``
     - a decode job with HARQ set that the build refuses as unsupported is never held back by the lock, never turned away as HARQ invalid and never an owner of its process
   * - ``a_refused_no_entry``
     - the commit of such a job adds no entry to the invalid-process table

The AXI4 checker holds these properties on both masters:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``aw_hold``, ``w_hold``, ``ar_hold``
     - valid stays high and the payload stable until ready
   * - ``r_hold``, ``b_hold``
     - the same for the memory model's responses
   * - ``aw_form``, ``ar_form``
     - INCR, 64-byte beats, at most 64 beats, 64-byte aligned address, ``cache`` 4'b0011, ``prot`` 3'b000
   * - ``aw_4k``, ``ar_4k``
     - no burst crosses a 4 KB boundary
   * - ``aw_client``, ``ar_client``
     - the ID belongs to a client of that direction (data reads 0 to 3, data writes 4 to 7, HARQ read 0, HARQ write 1)
   * - ``reads_limit``, ``writes_limit``
     - at most 32 bursts outstanding per direction
   * - ``write_lengths``
     - each write data burst has as many beats as its address burst, ``wlast`` on the last
   * - ``r_expected``, ``b_expected``
     - a response only for an open burst of its ID
   * - ``quiet_in_reset``
     - ``awvalid``, ``wvalid`` and ``arvalid`` are low at every edge after one where ``rst_n`` was sampled low
   * - ``no_transfer_in_reset``
     - no channel completes a handshake at an edge after one where ``rst_n`` was sampled low. The R and B handshakes depend on the memory model too, which stands for an interconnect port reset with the same ``rst_n``

The AXI4-Lite checker holds handshake stability on all five channels, OKAY
responses, a write response only after both address and data were taken, and
read data only after an address. ``awready``, ``wready``, ``arready``,
``bvalid`` and ``rvalid`` must be low at every edge where ``rst_n`` is low,
the first reset cycle included, because the interface specification gates
them by ``rst_n``. ``bvalid``, ``rvalid`` and ``irq`` must be low at every
edge after one where ``rst_n`` was sampled low, which takes in the first cycle
with ``rst_n`` high, and in that cycle every request presented on AW, W or AR
must be taken. The specification says nothing of the masters' ``bready`` and
``rready`` in reset, so they are not checked. The design's own AXI checker,
``rtl/chk/uln_axi_chk.sv``, is bound on both masters as well.

Probe
-----

Some tests need the order of two events inside the design, which the ports
do not show. They read design state through ``dv/tb/uln_tb_design_probe.sv``,
which holds every hierarchical name that the top-level tests use, so a rename
in the RTL is fixed in that file alone. The module is instantiated in the
testbench top and hands the tests an object of a class declared inside it,
which implements ``uln_tb_probe`` of the testbench package, because a
package may not hold hierarchical names. The bound checkers and cover
modules are not part of it.

.. list-table::
   :header-rows: 1

   * - Reading
     - Design state
     - Used by
   * - core view
     - per core, the start handshake with its slot and block, the result valid with its slot, block and dropped flag, ``start_ready``, the core state (decoding or not), the retry attempt and slot, and the sequencer's state of the core's two banks
     - ``tb_throughput``, ``tb_throughput_harq``, ``tb_cores_order``, ``tb_cores_retry``, ``tb_cores_kill``, ``tb_cores_reset``, ``tb_cores_queues``, ``tb_cores_full``
   * - fill view
     - the fill command handshake with its LLR address, core, bank and slot, the input path's done and the bank hand-over
     - ``tb_cores_kill``, ``tb_fill_harq``
   * - kill causes
     - the job table's abort kill and bus error per slot
     - ``tb_abort_error_cycle``
   * - error captures
     - the data master's read and write error captures per slot
     - ``tb_abort_error_cycle``, ``tb_rw_error_cycle``

Blocks leave the design in block order whichever core decoded them, so
which core holds a block, when it finishes, and whether two decodes overlap
cannot be seen at the ports. The abort tests need the cycle in which the
job table takes each kill cause, and the specification gives no latency from
an error beat on the bus to the table. ``tb_rw_error_cycle`` places the two
error responses in one cycle by the memory model's holds and checks that at
the ports, and uses the error captures only to confirm that they met inside
the data master too.

Builds and running
------------------

Four Verilator models are built once each and run every test with
plusargs. ``build/tb_full_lanes32`` and ``build/tb_full_lanes384`` are the
shipped default build (``JOB_SLOTS`` 8, ``ENCODER_EN``, ``HARQ_EN`` and
``RETRY_EN`` set) at ``LANES`` 32 and 384. ``build/tb_bare_lanes32`` leaves
the encoder and the HARQ combiner out and runs ``tb_harq_none``,
``tb_encode_none``, ``tb_spec_build_bare`` and ``tb_random_bare``.
``build/tb_noretry_lanes32`` leaves the retry out, has ``JOB_SLOTS`` 3 and runs
``tb_spec_build_noretry``, ``tb_random_noretry`` and the three ``tb_refused_harq*``
tests.
CAPABILITY must report ``TB_CORES`` decoder cores, 2 in
every build. A test is run with ``make run-tb_<name>`` and passes only when
the simulator exits with 0 and prints ``PASS``. Its log is
``build/tb_<name>/sim.log``. Every run uses ``+verilator+seed+7`` unless its
row below names another seed.
Every run also reads ``build/model/code_sizes.txt`` through ``+code_sizes``.
The model writes the lifting sizes, the lifting-size sets and the row and column
counts of both base graphs there from py3gpp, and the testbench segments every
transport block with them. The ``core_lanes32``, ``core_bg1_z384`` and
``datapath_shifter`` unit benches read the same file through the same loader.
A run without that file stops with an error. Descriptor fields and
record fields take their positions from ``include/uln_regs.h``.
A ``$error`` or ``$fatal`` at elaboration, such as a failed parameter check,
stops every simulation build (``-Werror-USERERROR -Werror-USERFATAL``), the
lint, ``make elab`` and every proof, while most other Verilator warnings of a
simulation build are only printed.

The HARQ tests program HARQ_BASE to 0xFFF8_0000 and HARQ_STRIDE to 0x1_A9C0
at start, so process addresses cross the 4 GB line, and read CAPABILITY and
fail while it does not report the feature they test.

Vectors come from the bit-true model. The case set
(``dv/tests/cases/lanes32.vec``, ``large.vec``, ``encode.vec``) is made by
``make model-cases``, the bulk set (``random_lanes32.vec``, ``multiblock.vec``,
``throughput.vec`` and others) by ``make vectors``, the HARQ set
(``harq.vec``, ``harq_large.vec``, ``harq_ncb.vec``, ``harq_ncb_large.vec``) by ``make harq-cases`` and the encode set
(``encode_cases.vec``, ``encode_large.vec``, ``encode_loop.vec``) by ``make
encode-cases``, and the cover set (``cover.vec``) by ``make cover-cases``,
which runs ``python3 -m dv.coverage.cover_cases`` on the same model. The findings set
(``findings.vec``) is made by ``make findings-cases``. The throughput and input-path set (``throughput_harq.vec``,
``fill.vec``) is written next to the bulk set by ``python3 -m dv.model.gen
--set tput``, which the targets of ``tb_throughput_harq`` and
``tb_fill_harq`` run. The test targets depend on these targets. A HARQ job of the
HARQ set carries ``exp_harq`` lines, the model's soft buffer after the job
(D bytes per block in the job's format, blocks in order). The HARQ tests find their cases by
process number: 1 (one RV twice), 2 (RV 0 then RV 2), 3 and 4 (first
transmission with RV 2 and RV 3), 5 (saturated), 6 (limited buffer), 7
(maximum filler), 8 (Zc 2), 10 and 11 (ownership), 40 (three blocks), 12, 13,
42 and 43 (Ncb changed from job to job). In pairs 1, 2 and 7 the first
transmission fails and the combination passes. The jobs of ``harq_ncb.vec``
and ``harq_ncb_large.vec`` also carry ``exp_harq_image`` lines, the bytes of
the process from its base to the last byte any job of the file has written.
The model reads a byte that no job has written as 0.

A vector job carries its soft-buffer format as the job field
``harq_format`` (0 when absent), which is no descriptor field. The
companding tests (``tb_compand_*``) write HARQ_FORMAT with it before they
post the job, and only while no HARQ job is pending or in a slot. They fail
while CAPABILITY.COMPAND is clear. Every job they post is compared with the
model on its payload (hard bits), report words (iteration counts and CRC
flags) and record, and every soft-buffer byte of its process after the job.

Builds and jobs of make test and make coverage
----------------------------------------------

CI names ``test`` and ``coverage`` in one make command. Each top-level
testbench is then built once, instrumented, in ``build/coverage``, and every
top-level test runs there only. ``make test`` builds and runs the unit tests
in ``build`` and reads the top-level verdicts from ``build/coverage/runs``.
When ``formal`` is a goal as well, the proofs run under it alone. Run on its
own, ``make test`` builds the plain testbenches in ``build`` and runs every
test itself.

Each of the two targets works in two phases. One make first builds the
inputs of all the target's tests, and the runs start when every input is
built, so that no two runs build one folder at once. The builds listed in
``TEST_LONG_INPUTS`` are started first. The 384-lane testbench
(``dv/tb/tb.mk``) and the 384-lane core unit test (``dv/unit/core/core.mk``)
are listed, each by the makefile that defines it. Tests that use a listed
build run first. The case files and model vectors that the tests, the
coverage runs and the mutant copies share are made once, under the lock
``build/shared.lock``.

A Verilator build splits into verilation and the C++ compile, whose jobs
are set as follows (N is the number of processors).

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Jobs of
   * - ``JOBS``
     - N
     - a build made outside the two phases
   * - ``TEST_BUILD_JOBS``
     - 2, or 1 when N is 1
     - each build of the input phase except the testbenches
   * - ``TB_LARGE_JOBS``
     - 4 from N = 8, 2 from N = 4, else 1
     - the 384-lane testbench compile, outside the job server
   * - ``TB_SMALL_JOBS``
     - 2 from N = 8, else 1
     - each 32-lane testbench compile, outside the job server

The testbench compiles run outside the job server because Verilator's own
make would otherwise take one slot at a time behind shorter work that no
test waits for. Their C++ is always split into the same compile units
(``--output-groups``), four at 384 lanes and two at 32 lanes, so the code
compiled and its processor time are the same on every machine and only the
number of units compiled at once changes. On two processors each testbench
compiles one unit at a time in the slot its recipe holds. The 384-lane
build, the longest chain of a CI run, then keeps one processor while the
other work fills the second.

When ``ccache`` is installed, Verilator's makefiles compile through it
(``OBJCACHE``), with one cache in ``build/ccache`` for the whole command.
Builds with the same compiler flags then share the compiled Verilator
runtime, and a mutant copy can share every file whose C++ the mutation
leaves unchanged. Paths under the top folder are hashed as relative paths
(``CCACHE_BASEDIR``), so that a copy of the tree finds the same entries.
The unchanged copy on which ``make mutants`` first builds and runs each
mutant test therefore takes the objects of the tree's own build of that test
when ``make test`` has made it earlier in the same command.
``.ci/run`` installs ``ccache``.

Tests
-----

The build column gives the lane count of the default build, or names the
bare build or the build without retry.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Stimulus and checks
     - Cover points
     - Covers
   * - ``tb_regs``
     - 32
     - Reset value of every register. Field masks of every RW register, bits that read as zero, every register written with all ones and then all zeros and read back whole against the fields of the register table, write-only registers read zero before and after writes (both ABORT writes are refused on disabled rings), RO registers ignore writes, W1C bits stay clear, byte strobes, undefined offsets read zero and ignore writes, a write and a read presented together return the written value, QUIESCE with no job, and a second reset with CONTROL, IRQ_ENABLE, OFFSET_BG2, COAL_TIMER and both ARB_WEIGHT registers off their reset values.
     - ``uln_tb_axil_chk`` (write and read together)
     - register access types
   * - ``tb_decode_one``
     - 32
     - One decode job end to end, then CONS, SEQ, CPL_PROD, IRQ_PENDING, IRQ_STATUS, STATUS.IDLE, and ``irq`` against IRQ_ENABLE.
     -
     - one job end to end
   * - ``tb_arbitration``
     - 32
     - Jobs posted on several rings with fetch disabled, then enabled. The descriptor reads must follow strict order, weighted round robin with weights 3, 1, 2, 0 (as 1) and 4, and two strict queues over weighted ones.
     - ``c_arb_weight_zero``, ``c_arb_strict_over_weighted``
     - arbitration rule
   * - ``tb_backpressure``
     - 32
     - Every job of the case, bulk and bulk-encode sets except HARQ combining jobs, shuffled over all eight rings of 8 entries (ring wrap), with random ready at 60 percent on every channel of the data master, latency 1 to 48 and interleaved read beats, which must occur. Reserved descriptor bits and address bits 63 to 48 are set at random on half the jobs.
     - ``c_r_interleaved``, ``c_r_out_of_order``, ``c_ring_wrap``, ``c_set*``, ``uln_tb_axi_chk`` (W before AW)
     - R10 (early-termination counts on noisy vectors)
   * - ``tb_bus_error_fetch``
     - 32
     - SLVERR on the second descriptor of a ring, DECERR on another ring. FETCH_ERROR, the GLOBAL_ERROR queue bit, IRQ_STATUS.ERROR and ``irq`` are set, CONS and SEQ stay, other rings run, and ERROR cannot be cleared in IRQ_STATUS. Clearing FETCH_ERROR in the ring's STATUS clears the GLOBAL_ERROR bit and the other way round, and the ring resumes at the same descriptor.
     - ``g_read0.c_error`` (data)
     - fetch error
   * - ``tb_bus_error_job``
     - 32
     - One error response each on an LLR read, a CSI read, a payload write and a report write of a job with three jobs queued behind it and one on another ring, chosen by address, and one on the second LLR burst of a job chosen by ID and burst count. The job completes with bus error, the others match the model, and the time from the error to the record is printed and bounded by 50,000 cycles.
     - ``g_read1`` and ``g_read2``, ``g_write4`` and ``g_write6`` errors (data)
     - R1 (single-block jobs)
   * - ``tb_bus_error_cpl``
     - 32
     - SLVERR on the second completion record. GLOBAL_ERROR bit 0 and ``irq`` are set, CPL_PROD stays at the failed record, no record is written for 20,000 cycles nor after the bit is cleared, and after a reset a new job completes.
     - ``g_write7.c_error`` (data)
     - completion write error
   * - ``tb_abort``
     - 32
     - Abort of a job while its input is read and of one while it decodes (killed, status aborted, later jobs match the model). Under QUIESCE, four aborts to unfetched jobs of one ring are pending and appear in PENDING_ABORT, a fifth is refused with the table full, and a repeated abort of a pending job still answers pending. Refused aborts of a completed job, a never-posted sequence number, an empty ring and a disabled ring. Pending-aborted jobs complete aborted without touching their buffers. Enabling a ring again empties its pending aborts, so the reused sequence number 0 decodes normally.
     - ``c_abort_killed``, ``c_abort_pending``, ``c_abort_pending_again``, ``c_abort_refused_table_full``, ``c_abort_refused_unposted``, ``c_kill_fill``, ``c_kill_decode``
     - R5, R1 (abort)
   * - ``tb_abort_race``
     - 32
     - 24 aborts swept in 8-cycle steps across a job's completion write. Killed or pending aborts must give status aborted, refused ones a model result, and no job gets two records. The sweep must see at least one killed and one refused abort.
     - ``c_abort_killed``, ``c_abort_refused_committed``
     - R5 (abort at the commit point)
   * - ``tb_abort_error_cycle``
     - 32
     - The delays from an LLR read error and from an ABORT write to the job table are measured first. Aborts are then swept over 13 steps around the error's cycle, and each job must complete with bus error when the error reached the job table (probe) before the three decision cycles of the abort, which end in the cycle of its kill, and aborted otherwise, and every abort must answer killed. At least one step must put the error in the decision cycles.
     -
     - an error response that reaches the job table while an abort of its job is decided
   * - ``tb_abort_error_llr``
     - 32
     - A decode job with A = 64, Qm 2 and G = 40 has its LLR buffer in one 64-byte word, so its LLR read is one beat. That beat is held and answered with SLVERR, and an ABORT of the job arrives d cycles after the beat's R handshake, for d from -7 to 6 with one job per value, on a quiet bus. Both events are scheduled ahead and measured at the ports, and the measured d must be the planned one. CPL_CTRL.ENABLE is clear from the post until the abort has its outcome, so the record cannot be issued before it. ABORT_STATUS must read killed, the record must carry status aborted for d of 0 or less and bus error for d of 1 or more, every job gets exactly one record, and a job on another ring after each step must match the model. The d, both cycles and the status of every step are printed.
     -
     - an abort and an error response of one job, the first cause deciding
   * - ``tb_abort_error_llr_beats``
     - 32
     - The sweep of ``tb_abort_error_llr`` on the first LLR burst of the case vector with the most LLR bytes, which must have more than one beat. The hold answers SLVERR on the first beat and OKAY on the others, and d counts from the handshake of the last beat, where a read burst's error response is taken.
     -
     - an error on a beat before the last of a read burst
   * - ``tb_abort_error_payload``
     - 32
     - The sweep of ``tb_abort_error_llr`` on the write response of the first payload burst of a decode job, answered with SLVERR on B.
     -
     - an abort and a write error response of one job
   * - ``tb_abort_error_harq_read``
     - 32
     - The sweep of ``tb_abort_error_llr`` on the first soft-buffer read of a combining job on process 60, with SLVERR on its last beat. Every record must also carry HARQ_INVALID, and the invalid-process table must hold process 60 after each step and be empty after a HARQ_INV_CLEAR of it. After the sweep a first transmission and a combining job on process 61 must match the model, soft buffer included.
     -
     - an abort and an error response on the HARQ master
   * - ``tb_abort_error_harq_write``
     - 32
     - The sweep and checks of ``tb_abort_error_harq_read`` on the write response of the first soft-buffer write of a first transmission on process 60, answered with DECERR on B.
     -
     - an abort and an error response of the HARQ write-back
   * - ``tb_r13_reuse``
     - 32
     - A job on ring 2 completes, and three more move the ring so that a new job lands on its ring index. An abort of the completed job's sequence number must be refused, first while the new job is held unfetched by QUIESCE and then while it is in a slot behind slow reads. No pending-abort entry is left, and the new jobs match the model.
     -
     - R13
   * - ``tb_r13_old_in_slot``
     - 32
     - A long job on ring 3 decodes while a new job is posted on its ring index and aborted by its own sequence number, once in a slot (killed) and once held unfetched by QUIESCE (pending, no data moved). The old job must not complete at the abort and must match the model, and the new job completes aborted.
     -
     - R13
   * - ``tb_seq_wrap``
     - 32
     - 65,532 descriptor-error jobs on ring 6, then six jobs across the SEQ wrap held unfetched. The jobs with numbers 65,535 and 0 are aborted as pending, an abort of 2 (not posted) and of 65,531 (completed) are refused, and PENDING_ABORT holds exactly the two entries. After the resume SEQ reads 2, and a running job after the wrap is killed by its own number.
     -
     - R13 across the sequence number wrap
   * - ``tb_desc_error``
     - 32
     - Each descriptor error of the validation list (opcode, TBS 0, 28 and over 152 blocks, QM, MAX_ITER 0, G 0 and not a multiple of QM times layers, E of 2^20, LBRM with TBS_LBRM 0, Zc above ``LANES``), the check order (opcode before unsupported before field checks), unsupported encode and HARQ, and every case and encode vector that asks for a missing feature. None of these jobs touches its buffers, and a valid job after them decodes.
     - ``c_rule_*`` but ``c_rule_unsupported`` and ``c_rule_e_range``
     - unsupported features, descriptor errors
   * - ``tb_ncb_filler``
     - 32
     - LBRM jobs whose Ncb ends at the filler end (K - 2 Zc) and at 1 must complete with a descriptor error and move no data, and a valid job after them must match the model.
     -
     - Ncb inside the filler
   * - ``tb_short_g``
     - 384
     - A multi-block job with G / (Qm layers) equal to C - 1, and equal to 1, must complete with a descriptor error and move no data, and a valid job after them must match the model.
     -
     - E_r = 0 refused
   * - ``tb_cpl_full``
     - 32
     - A completion ring of 4 holds 3 records while CPL_CONS is held back, CPL_PROD stays for 5,000 cycles, then each CONS step releases exactly one record. With CPL_CTRL.ENABLE clear no record is written until it is set again.
     - ``c_cpl_ring_full``
     - completion ring full and resumed
   * - ``tb_irq``
     - 32
     - Count trigger at 3 (no ``irq`` after 2, ``irq`` within 8 cycles of the third record's response), IRQ_ENABLE masking, W1C clearing IRQ_PENDING, the count trigger firing when COAL_COUNT is lowered to IRQ_PENDING, timer trigger of 400 cycles alone (``irq`` 400 to 416 cycles after the oldest record's response, also with a second completion inside the window), and the count trigger with a long timer.
     - ``c_irq_count``, ``c_irq_timer``, ``c_irq_count_before_timer``
     - interrupt coalescing
   * - ``tb_irq_saturation``
     - 32
     - COAL_COUNT 0xFFFF and 65,534 descriptor-error completions leave ``irq`` low. The next one sets COMPLETION and ``irq``, 70 more leave IRQ_PENDING at 0xFFFF, and clearing COMPLETION resets IRQ_PENDING to 0 before three more completions and a decode count from there.
     -
     - IRQ_PENDING saturation
   * - ``tb_quiesce_reset``
     - 32
     - QUIESCE under traffic: STATUS.IDLE and QUIESCED with no burst open at the memory, no fetch or burst for 3,000 cycles, every fetched job completed and no unfetched one. Clearing QUIESCE resumes. A second quiesce is followed by reset, reset values, and a new job.
     - ``c_quiesce_busy``
     - R3 (quiesce then reset)
   * - ``tb_reset_traffic``
     - 32
     - Reset while reads are open, and again in the middle of a write burst, with the memory model ports reset too. A read and a write in the first cycle after reset, reset values, no burst for 500 cycles, then new jobs complete.
     - ``c_reset_in_write``, ``g_records.c_first_record_after_busy_reset`` (data)
     - R3 (reset in mid-traffic)
   * - ``tb_rand_init``
     - 32
     - Random initial state of every flop (``+verilator+rand+reset+2``), reset, reset values and two jobs.
     -
     - control state reset
   * - ``tb_cases``
     - 32
     - Every job of ``lanes32.vec``.
     -
     - all case vectors
   * - ``tb_corner_zc_min``
     - 32
     - Jobs with Zc 2.
     - ``c_zc_min``
     - smallest lifting size
   * - ``tb_corner_filler``
     - 32
     - Jobs with at least four columns of filler bits, among them BG2 with A of 104 and 168.
     - ``c_filler_four_columns``
     - maximum filler, R9
   * - ``tb_corner_rv_mid``
     - 32
     - Jobs with RV 1, 2 or 3.
     - ``c_decode_rv1`` to ``c_decode_rv3``, ``c_k0_*``
     - redundancy version starting mid-buffer
   * - ``tb_corner_saturated``
     - 32
     - Jobs whose LLRs are all 127, -127 or -128.
     - ``c_llr_beat_saturated``
     - all-saturated LLRs
   * - ``tb_corner_first_sweep``
     - 32
     - Early-termination jobs that stop after the first sweep.
     - ``c_stop_first_sweep``
     - termination in the first sweep
   * - ``tb_corner_early_term``
     - 32
     - Early-termination jobs that stop later, including stops before a shorter layer.
     - ``c_stop_later_sweep``
     - R7, R10
   * - ``tb_corner_lbrm``
     - 32
     - Limited-buffer jobs on every RV.
     - ``c_decode_lbrm``
     - limited buffer
   * - ``tb_corner_repetition``
     - 32
     - Jobs whose E exceeds the non-filler circular buffer, including +31 and -31 on alternate streams, each placed at LLR buffer alignments 0, 1, 33 and 63.
     - ``c_repetition``
     - repetition, R4
   * - ``tb_corner_csi``
     - 32
     - CSI-mode jobs.
     - ``c_decode_csi``
     - CSI, R11 (CSI decode)
   * - ``tb_corner_retry``
     - 32
     - Retry jobs, with and without offset overrides.
     - ``c_decode_retry``, ``c_retry``
     - retry with the second offset
   * - ``tb_numerics_front_end``
     - 32
     - HARQ first transmissions of ``numerics_front_end.vec`` without repetition, each LLR buffer holding every byte from -128 to 127, at scales 0, 1, 3, 64, 128, 160, 256, 384, 2047, 2048 and 4095 over every Qm. The soft buffer after each job holds the channel LLR of every position and must equal the model's, as must payload, reports and record.
     -
     - scale and clip, rounding half away from zero at ties, -128 read as -127
   * - ``tb_numerics_csi``
     - 32
     - CSI-mode first transmissions of ``numerics_csi.vec``, CSI bytes 0, 1, 2, 32, 63, 64, 65, 66, 96, 127, 128, 129, 192, 254 and 255 against every input byte, for every Qm, Qm 4 with two layers, and scales 8, 64, 2048 and 4095, compared as above.
     -
     - CSI gain, threshold of 1, one CSI byte per modulation symbol
   * - ``tb_numerics_harq``
     - 32
     - ``numerics_harq.vec`` on one process (BG2, Zc 7, ten LLRs per position) with ready at 70 percent and latency up to 24 on both masters: a first transmission whose folds end at 127, -127, 100, -100, 1, -1 and 0, a combination whose folds saturate inside a window (five +31 then five -31, the reverse, alternating, all +31, all -31), a combination with RV 2 and a new first transmission. Every soft buffer must equal the model's, and the combined buffer must hold 127, -127 and 0 and never -128.
     -
     - fold of repeated LLRs before the saturating add to the stored value, R4
   * - ``tb_numerics_offsets``
     - 32
     - ``numerics_offsets.vec``: one BG1 and one BG2 channel each decoded with descriptor offsets 0, 1, 15, 16, 30 and 31, and retry jobs whose first attempt fails, with either override alone and both (31 then 0, 0 then 31). OFFSET_BG1 and OFFSET_BG2 are then written with 31 and 0 (retry 0 and 31), read back, and ``numerics_offsets_regs.vec`` decodes with and without overrides.
     -
     - offset per base graph and per job, retry offset, offsets 0 and 31
   * - ``tb_numerics_rate``
     - 32
     - ``numerics_rate.vec`` at BG2 A = 168 (Zc 32, 136 filler bits), HARQ first transmissions and plain decodes, with ready at 70 percent and latency up to 24 on both masters: every RV with and without wrap, and limited buffers with Ncb 258 and 259 (just past the filler end), 600 and 601, 1,599 and 1,600. RV 2 and 3 at Ncb 258 and RV 1 at 600 and 601 start inside the filler. TBS_LBRM of 2^32 - 1, 1,431,656,099 and 0xAAAAAAAB give Ncb = N although their triple does not fit 32 bits.
     -
     - limited buffer, k0 from Ncb, filler skipped by the selection, every RV at the largest filler
   * - ``tb_numerics_erased``
     - 32
     - ``numerics_erased.vec``: blocks whose LLRs are all 0 (BG1 with and without early termination, BG2 at the largest filler), LLRs at scale 0, CSI bytes of 0, 1 and 64 on one channel, an erased first transmission with RV 2 followed by a noiseless combination with RV 0, and a noiseless first transmission followed by an erased combination with RV 2. Erased blocks must decode to zeros with the CRC passing, and the noiseless HARQ blocks stop after one or two sweeps as the highest-column rule of the active layers gives.
     -
     - every LLR erased, hard decision of zero, active layers with HARQ
   * - ``tb_large``
     - 384
     - Every job of ``large.vec`` (Zc up to 384, Qm 1 at Zc 384, a BG1 block with an all-filler column, two blocks). The input rate of the largest job is printed.
     -
     - R6 (Qm 1 at Zc 384), R9 (BG1)
   * - ``tb_multiblock``
     - 384
     - Every job of ``multiblock.vec`` (C of 2 to 4 on both base graphs).
     - ``c_multi_block``, ``c_cores_both_decoding``
     - blocks on two cores in order
   * - ``tb_kill_multiblock``
     - 384
     - A read error inside block 1 of a multi-block job, a payload write error, and an abort while a multi-block job decodes, each with every multi-block job without HARQ queued behind it. The HARQ jobs of ``multiblock.vec`` are left out, because the test programs no HARQ stride.
     - ``c_kill_token``, ``c_kill_concat``
     - R1 (multi-block)
   * - ``tb_rw_error_cycle``
     - 384
     - The multi-block job with the most blocks on ring 0 and another multi-block job on ring 1, nine times. The first LLR burst of the job's last block is held with SLVERR on its last beat, and its first payload burst is held with a SLVERR write response. Once both wait, the write response and the read's last beat are released at skews of -4 to 4 cycles. At skew 0 both must be taken in one cycle. The job must complete once with bus error and BLOCKS equal to C, the job beside it and two jobs after the sweep must match the model, and at some skew the data master's read and write error captures of the slot must meet (probe).
     -
     - an error fails only its own job, read and write errors of one slot in one cycle
   * - ``tb_r1_concat_hold``
     - 384
     - The multi-block job with the largest K' and C of 3 or more, with the multi-block jobs without HARQ behind it on its ring and a job on another ring. The first LLR burst of block 1 that shares no line with block 0 is held, so block 1 cannot load, and the first payload burst of block 0 is held once its data is in. Block 0's payload must not end on a 64-byte word, so the concatenator keeps its tail. After 3,000 more cycles the write is answered with SLVERR, and in a second round the job is aborted (outcome killed) and the write answered OKAY. The read is answered 2,000 cycles later, and the job must not complete before that. It completes with bus error and BLOCKS equal to C, or aborted, its record address follows both held responses, no payload byte past block 0 and no report word past the first is written, and every other job matches the model.
     -
     - R1 (kill while the concatenator holds block 0)
   * - ``tb_r5_cpl_full_aborts``
     - 32
     - A completion ring of four holds three records while CPL_CONS stays put, and JOB_SLOTS jobs take every slot, the LLR read of one of them held so that it cannot finish. Six jobs are posted on ring 3. Two aborts of them answer pending while the read is held, a third as the held jobs run on, and once every slot job has written its outputs, or after 100,000 cycles, a fourth answers pending, a fifth refused, a repeat pending, and an abort of a slot job killed. Every ABORT write must be answered within 1,000 cycles, and PENDING_ABORT must hold the four. For 5,000 cycles CPL_PROD, CONS and SEQ of ring 3 stay put. Once CPL_CONS moves, the pending-aborted jobs complete aborted without touching their buffers, the killed job aborted, and the rest match the model.
     -
     - R5 (abort with the completion ring full and every slot taken)
   * - ``tb_r7_stop_retry``
     - 32
     - The stop-and-retry jobs of ``findings.vec`` (BG1 Zc 28 and BG2 Zc 28), each a valid codeword whose TB CRC fails, at an SNR where both attempts stop before a shorter layer after more than one sweep. Three rounds over the rings, each such job followed by a case job on its ring and one on the next ring. Every job matches the model, the retried ones with RETRY_USED and a report word with the retried flag.
     -
     - R7 (retry of the block that stopped before a shorter layer)
   * - ``tb_rv1_filler_start``
     - 32
     - The full-buffer BG1 RV 1 jobs of ``findings.vec``, whose k0 of 17 Zc lies in the filler range: decodes at A = 32 (Zc 3, k0 51, filler 42 to 59) and A = 96 (Zc 6, k0 102, filler 100 to 119) with and without repetition at LLR alignments 0 and 33, HARQ first transmissions on processes 60 and 61, whose soft buffer shows every position, and encodes, with ready at 70 percent and latency up to 24 on both masters. The test stops when a job's k0 is not in the filler range.
     -
     - selection starting at the first non-filler position after k0
   * - ``tb_throughput``
     - 384
     - Eight BG1 Zc 384 blocks at 8 iterations without early termination, posted together. Cycles per block are taken between record responses once every core is busy, and again for each core between its block starts (probe). Information bits per clock per core are printed against the specification's 2.5, with the number of layers the block activates. The jobs are checked against the model. The test fails when either figure of a core is below 2.5 bits per clock.
     -
     - R8, throughput target
   * - ``tb_cores_order``
     - 384
     - Every multi-block job of ``multiblock.vec`` and ``random.vec`` on the queue each names, with 80% ready and up to 24 cycles of latency on the data master. At least one block must finish before the block ahead of it in its job.
     - ``c_cores_out_of_order``
     - blocks finishing out of order on two cores
   * - ``tb_cores_retry``
     - 384
     - Every job of ``lanes32.vec`` and ``random.vec`` whose model result used the retry, each followed by the throughput block on another queue. A retry attempt on one core must overlap a decode on the other.
     -
     - retry beside a decode
   * - ``tb_cores_kill``
     - 384
     - The multi-block job with the most blocks and retry set, queued behind two throughput blocks and ahead of the other multi-block jobs: an abort once its blocks hold all four banks, an LLR read error in its last block, and an abort while both cores decode it. Every later job must complete against the model.
     - ``c_kill_loaded``
     - kill with blocks in every bank and on both cores
   * - ``tb_cores_reset``
     - 384
     - Reset after both cores have decoded at once for 100 cycles, with random ready and latency on the data master. The data master's memory model must hold no open burst, both cores must be idle with free banks, the registers must hold their reset values and no burst may follow for 500 cycles. The multi-block jobs then decode cleanly.
     -
     - reset with both cores decoding
   * - ``tb_cores_queues``
     - 384
     - The multi-block jobs, ``large.vec`` and 12 jobs of ``lanes32.vec``, twice over all eight queues, with strict priority on queues 0 and 1 and weights on the others. The cores must decode blocks of different jobs at the same time.
     -
     - eight queues over two cores
   * - ``tb_cores_full``
     - 384
     - The multi-block jobs twice on two queues with WREADY held low. Every bank must be loaded and both result buffers held, and no W beat may be taken in the next 2,000 cycles. The jobs then drain.
     -
     - banks and result buffers full under write backpressure
   * - ``tb_cores_random``
     - 384
     - Every job of ``random.vec``, HARQ pairs included, on the shipped build.
     -
     - random jobs with HARQ on two cores
   * - ``tb_throughput_harq``
     - 384
     - The measurement of ``tb_throughput`` on ``throughput_harq.vec``, the same block as a HARQ first transmission, with each of the eight jobs on its own process. Every core must reach the specification's 2.5 information bits per clock. Every soft buffer is compared with the model's after its job and again after the last job, and the HARQ master must see writes and no read.
     -
     - R8 with HARQ, combining pass beside the cores
   * - ``tb_fill_harq``
     - 384
     - One BG1 Zc 384 block at E = 64,000 (Qm 2) and at E = 25,344 (Qm 1), each with and without HARQ first transmissions, from ``fill.vec``. The blocks stop early, so the cores take them faster than the input path loads them. Three jobs run one at a time for the latency from the sequencer's fill command to the bank handed over, and twelve are posted together for the interval between banks handed over. Only intervals whose next fill command came before the earlier block left are counted. The mean interval must not exceed 1,476 cycles (half a block time). The latency is printed with its comparison to 1,476 cycles and does not fail the test.
     -
     - R11 at the top level
   * - ``tb_harq_combine``
     - 32
     - Processes 1 and 2 in two rings with a decode job, random ready and latency on both masters, then the pairs again on process 101 in one ring and on process 65,535 from two rings.
     - ``c_harq_combine``, ``c_combining``, ``c_harq_fail_then_pass``
     - HARQ combining, RV 0 then RV 2
   * - ``tb_harq_rv_mid``
     - 32
     - First transmissions with RV 2 and RV 3, then again over soft buffers that hold the other job's values. No HARQ read burst at all.
     - ``c_harq_first_rv_mid``, ``c_first_transmission``
     - first transmission skips the read
   * - ``tb_harq_corners``
     - 32
     - Pairs on processes 5 to 8: saturated LLRs with about six copies per position combined into saturation, limited buffer (RV 0 then 3), maximum filler (filler stored as +127), Zc 2. Then HARQ_STRIDE below C S gives a descriptor error and no HARQ burst.
     - ``c_combine_saturated``, ``c_rule_harq_stride``
     - HARQ corner cases
   * - ``tb_harq_lock``
     - 32
     - With HARQ write responses 3,000 to 4,000 cycles late, a first transmission and its combining job in one ring, and again in two rings, each with a job on another process in another ring. The combining job's first read must come after the response of every earlier write to the process, and after every line of its blocks was written, and the other job's first HARQ write must come before that read.
     - ``c_harq_held_other_passes``
     - HARQ ownership, ordering of two jobs on one process
   * - ``tb_harq_abort``
     - 32
     - Abort of a first transmission on process 20 while its write-back is open, with a combining job queued behind it (HARQ invalid, no data moved, HARQ_INVALID set on the aborted job). A first transmission clears the entry and a combination decodes. Abort on process 21 while the LLRs are read and before any HARQ write, a combining job completing HARQ invalid, HARQ_INV_CLEAR, and a combination over a soft buffer loaded by the testbench.
     - ``c_kill_writeback``, ``c_kill_pass``, ``c_kill_harq_job``, ``c_abort_before_harq_write``
     - R2, R12, abort while HARQ write-back is in flight
   * - ``tb_harq_kill_window``
     - 32
     - A first transmission on process 40 writes one payload beat and no reports, and its payload response is held while a combining job on process 40 waits in another ring. The completion ring is disabled, the response is released and the holder is aborted with no burst open, so it is killed between its last response and its record. For 3,000 cycles the waiting job must read no LLR and make no HARQ burst. With the ring enabled again the holder completes aborted with HARQ_INVALID, the combining job completes HARQ invalid after the holder's record and moves no data, and the table holds process 40. The same is done on process 41 with a first transmission waiting, whose first HARQ write must follow the holder's record address. It decodes as the model and removes process 41 from the table, and a combining job on process 41 then matches the model, soft buffer included. No access may fall in the window that the ports cannot resolve.
     -
     - R2, HARQ ownership, abort of a holder after its last response
   * - ``tb_harq_inv_full``
     - 32
     - Nine first transmissions killed by LLR read errors on processes 30 to 38. After eight the table is full, the ninth completion waits with GLOBAL_ERROR bit 1, IRQ_STATUS.HARQ_INV_FULL and ``irq`` set, and is written after one HARQ_INV_CLEAR. Both bits clear by W1C, and a clear of an absent process changes nothing.
     - ``c_harq_invalid_full``
     - R12 (read error before any HARQ write), table full
   * - ``tb_harq_bus_error``
     - 32
     - SLVERR on the first HARQ write of a first transmission and DECERR on the HARQ read of a combining job, each beside a HARQ job on another process and a decode job. The failing job completes with bus error, C blocks and HARQ_INVALID, its process enters the table, and the others match the model.
     - ``g_read0.c_error`` and ``g_write1.c_error`` (HARQ)
     - an error fails only its own job
   * - ``tb_harq_reset``
     - 32
     - Reset while a HARQ write burst is half done, with the memory model ports reset too, reset values and an access in the first cycle after reset, no burst for 500 cycles, then HARQ jobs on the same processes match the model.
     - ``c_reset_in_write`` (HARQ)
     - R3 on the HARQ master
   * - ``tb_harq_multiblock``
     - 384
     - Process 40 (three blocks, RV 0 then RV 2) and its first transmission again on process 41, random ready and latency on both masters.
     - ``c_later_block``
     - block offsets r S
   * - ``tb_harq_ncb``
     - 32
     - Two chains of ``harq_ncb.vec`` (BG1, A = 600, Zc 28, one block), each one payload on one process with random ready and latency on both masters. Process 12 takes the full buffer (Ncb 1,848), then TBS_LBRM 800 (Ncb 1,200), the full buffer again, which reads the first job's bytes past 1,200, and TBS_LBRM 1,000 (Ncb 1,500). Process 13 starts with TBS_LBRM 500 (Ncb 750), so the full-buffer job after it reads bytes no job wrote, and goes on with TBS_LBRM 1,200 (Ncb 1,800, S unchanged) and 800. The process is cleared to 0 before its chain, each job is posted when the one before it has completed, and after each job its record, payload, reports and every byte of its process's HARQ_STRIDE must equal the model's.
     -
     - soft-buffer layout when Ncb and S change on a process
   * - ``tb_harq_ncb_multiblock``
     - 384
     - The checks of ``tb_harq_ncb`` on ``harq_ncb_large.vec`` (BG2, A = 4,000, Zc 208, two blocks), so block 1 moves with S. Process 42 takes the full buffer (Ncb 10,400, S 10,432), TBS_LBRM 8,000 (Ncb 6,000, S 6,016, block 1 over the old block 0), the full buffer and TBS_LBRM 11,000 (Ncb 8,250). Process 43 takes TBS_LBRM 8,000, the full buffer and TBS_LBRM 11,000.
     -
     - block offsets r S when Ncb and S change on a process
   * - ``tb_harq_pending_abort``
     - 32
     - A first transmission on process 22 is posted while QUIESCE is set and aborted (pending, ring SEQ unchanged). After the resume it completes aborted with HARQ_INVALID set and moves no data, and the table holds 22. A combining job on 22 completes HARQ invalid with BLOCKS 0, a first transmission clears the entry, and the pair then matches the model.
     - pending abort of a HARQ job, combining job behind it
     - HARQ ownership (invalid-process table), R2, R5
   * - ``tb_harq_pending_abort_behind``
     - 32
     - On process 24, after a first transmission, a new first transmission is aborted while pending with a combining job right behind it in the same ring, and data write responses are made 1,500 cycles late from the resume on, so the aborted job's record is slow to complete. The combining job must complete HARQ invalid and move no data, and the table must hold 24.
     - combining job right behind a pending abort
     - HARQ ownership (a job aborted before it was fetched holds its process)
   * - ``tb_harq_pending_abort_sequence``
     - 32
     - The cases of ``tb_harq_pending_abort`` and then the case of ``tb_harq_pending_abort_behind`` at the usual write latency, in one run.
     - combining job right behind a pending abort, records flowing
     - HARQ ownership (a job aborted before it was fetched holds its process)
   * - ``tb_harq_pending_abort_held``
     - 32
     - The case of ``tb_harq_pending_abort_behind`` on process 23, with data write responses at their usual latency and CPL_CTRL.ENABLE cleared for 20,000 cycles from the resume, so the aborted job's record waits while the combining job is fetched. The combining job must wait for the aborted job's record, complete HARQ invalid and move no data, and the table must hold 23.
     - pending-aborted job whose record waits
     - HARQ ownership (a job aborted before it was fetched holds its process)
   * - ``tb_harq_record_window``
     - 32
     - A first transmission on process 50 (no reports, one payload beat) with its combining job waiting in another ring. The payload write response is held, the data master's address channel is stopped, and a job on process 51 is posted until its payload address is presented. The payload response is then released, so the record is issued while its address cannot be presented. The combining job must read the process before any completion address appears, and the read must fall after the holder's last response and before its record address. All three jobs must match the model, the window count must be non-zero and the invalid-process table must stay empty.
     - combining job dispatched between the holder's record issue and its record address
     - HARQ ownership (the hold ends at the issue of the record)
   * - ``tb_kill_order_waiting``
     - 32
     - A first transmission on process 30 (BG1, A = 640, Zc 32, Qm 2) has its soft-buffer write responses held at the memory while a first transmission of another transport block (A = 320, Zc 16) on process 30 is copied into a slot and aborted (outcome killed). The killed job must complete aborted with HARQ_INVALID set while the holder is still open, without moving data, and the table then holds 30. Once the responses are released the holder matches the model, and the table still holds 30 because the killed job was copied after the holder. The retransmission posted after both records must complete HARQ invalid with BLOCKS 0, move no data and make no HARQ burst, the soft buffer must still hold the holder's model values, and the table holds 30.
     -
     - HARQ ownership (a first transmission's record after a kill of a job copied after it)
   * - ``tb_kill_order_pending``
     - 32
     - The case of ``tb_kill_order_waiting`` with the second first transmission posted while CONTROL.ENABLE is clear and aborted while pending (ring SEQ unchanged, table empty). With CONTROL.ENABLE set again it is copied while the holder is open, and it must complete aborted and enter process 30 without waiting for the holder.
     -
     - HARQ ownership (a job aborted while pending and copied while another job holds its process)
   * - ``tb_kill_order_combining``
     - 32
     - The case of ``tb_kill_order_waiting`` with the killed job a combining job of the holder's transport block. A combining job posted after both records must complete HARQ invalid.
     -
     - HARQ ownership (a first transmission's record after a kill of a job copied after it)
   * - ``tb_kill_order_between``
     - 32
     - While the holder of ``tb_kill_order_waiting`` is open, a combining job of its transport block is copied into a slot, and then a first transmission of another transport block in a third ring is copied and killed. The killed job's record comes first. The combining job, dispatched after the holder's record, must complete HARQ invalid with BLOCKS 0, move no data and make no HARQ burst, the holder's soft buffer must be left as the model wrote it, and the table holds 30.
     -
     - HARQ ownership (combining jobs copied between a first transmission and a killed job)
   * - ``tb_kill_order_alone``
     - 32
     - Process 30 enters the table through an LLR read error on a first transmission (bus error, HARQ_INVALID set). A first transmission alone on the process then matches the model with status OK and removes the entry, and its combining job matches the model, soft buffer included.
     -
     - HARQ ownership (a first transmission removes an entry)
   * - ``tb_kill_order_later_first``
     - 32
     - A first transmission holds process 30 with its soft-buffer write responses held. A first transmission waiting behind it is killed after a first transmission of another transport block has been copied behind both. The holder's record leaves process 30 in the table, the later first transmission waits for the holder, matches the model with status OK and removes process 30, and a combining job after it matches the model.
     -
     - HARQ ownership (a first transmission copied after a killed job removes the entry)
   * - ``tb_compand_combine``
     - 32
     - In each of formats 0, 1 and 2, first transmissions followed by combining transmissions on several processes, one RV twice and RV 0 then RV 2, with random ready and latency on both masters.
     - ``g_format[0..2].c_format_first``, ``g_format[0..2].c_format_combined``, ``c_harq_block_6bit``, ``c_harq_block_4bit``
     - first and combining transmissions in each format
   * - ``tb_compand_third``
     - 32
     - In formats 1 and 2, a first transmission and two combining transmissions on one process, with RVs chosen so that some columns are received by no later transmission. The third job reads a history that was expanded, combined and compressed twice, and the columns not received again must keep their codes.
     -
     - compressed history combined again, codes of unchanged positions kept
   * - ``tb_compand_midbuffer``
     - 32
     - In formats 1 and 2, first transmissions with RV 1, 2 and 3 on empty soft buffers, then again over buffers that hold another job's codes. No HARQ read burst may be made.
     - ``c_harq_first_rv_mid``
     - a redundancy version starting mid-buffer on an empty companded buffer
   * - ``tb_compand_filler``
     - 32
     - In formats 1 and 2, first and combining transmissions with the most filler (BG2 with A of 104 and 168), so whole columns hold only filler positions, stored as code +31 or +7.
     - ``c_filler_four_columns``
     - maximum filler in each companded format
   * - ``tb_compand_saturated``
     - 32
     - In each format, first and combining transmissions whose LLRs are all 127, -127 or -128, combined into saturation, so the buffers hold the top codes of both signs.
     - ``c_combine_saturated``
     - all-saturated LLRs in each format
   * - ``tb_compand_unused``
     - 32
     - In formats 1 and 2 at Zc 7, whose columns end in unused high bits, the testbench loads a process's soft buffer with codes that include the unused pattern on every lane position of a column and with the unused high bits of each column set, then posts a combining job. The model reads the pattern as -112 or -28 and ignores the high bits. After the job no lane may hold the pattern and every unused high bit must be zero.
     - ``c_unused_code_read``
     - C2, the unused pattern on read
   * - ``tb_compand_format_change``
     - 32
     - HARQ_FORMAT is changed from 0 to 1, 1 to 2, 2 to 0 and 0 to 2 under QUIESCE with every slot empty. After each change the processes used before start again with a first transmission, followed by a combining transmission in the new format. With HARQ_STRIDE between C S of format 2 and C S of format 1, the same job completes with a descriptor error and no HARQ burst in format 1 and decodes in format 2.
     - ``c_harq_format_change``, ``c_rule_harq_stride_6bit``, ``c_rule_harq_stride_4bit``
     - C1, a format change under the software rule, the C S check with the sampled format
   * - ``tb_compand_regs``
     - 32
     - HARQ_FORMAT reads 0 after reset. Each of 0, 1 and 2 is written and read back, a write of 3 from each value leaves the value unchanged, bits 31 to 2 read zero, a write with the byte 0 strobe low changes nothing and one with only that strobe applies. CAPABILITY.COMPAND reads 1, and a second reset returns HARQ_FORMAT to 0 from 2.
     -
     - HARQ_FORMAT access, CAPABILITY.COMPAND
   * - ``tb_compand_regs_bare``
     - 32
     - On the build without the HARQ combiner, CAPABILITY.COMPAND reads 0.
     -
     - CAPABILITY.COMPAND of the bare build
   * - ``tb_compand_abort``
     - 32
     - In formats 1 and 2, an abort of a first transmission while its write-back is held open, with a combining job queued behind it that completes HARQ invalid and moves no data. A first transmission then clears the entry and a combining job matches the model.
     - ``c_kill_writeback``
     - an abort while companded write-back is in flight
   * - ``tb_compand_read_error``
     - 32
     - In formats 1 and 2, SLVERR and DECERR on a soft-buffer read of a combining job, beside a HARQ job on another process and a decode job. The failing job completes with bus error, C blocks and HARQ_INVALID, and its process enters the table, while the others match the model.
     - ``g_read0.c_error`` (HARQ)
     - an error response on a companded read
   * - ``tb_compand_random``
     - 32
     - 118 jobs in seven rounds whose formats are 1, 2, 0, 2, 1, 0 and 1, with first and combining transmissions on several processes and random ready and latency on both masters. HARQ_FORMAT is written between rounds under QUIESCE with every slot empty, and every process starts again with a first transmission after a change. Every job is compared with the model, soft-buffer bytes included.
     -
     - random jobs mixing formats across changes
   * - ``tb_compand_random_faults``
     - 32
     - The traffic and checks of ``tb_random_1`` over HARQ chains in formats 0, 1 and 2, with the environment changing HARQ_FORMAT under the rule whenever the next HARQ job needs another format, and with aborts and error responses. Jobs that overlap on a process or are killed skip the soft-buffer check, as in the other random tests.
     -
     - formats mixed with aborts and bus errors
   * - ``tb_compand_beats``
     - 384
     - BG1 combining blocks with the full buffer at Zc 384 in formats 0, 1 and 2 and at Zc 64 in format 1, with the HARQ master always ready at a fixed latency. The read and write beats of each block on the HARQ master are counted and printed. Each count must lie between ceil(D / 64) and the sum of the 64-byte words touched by the block's column requests, both computed by the testbench from the layout of the interface chapter, and each companded format must take fewer beats than format 0 at Zc 384.
     -
     - C3, pass timing in bus beats
   * - ``tb_high_addr``
     - 32
     - Every placement lies above 2^34, in three groups whose address bits 47 to 34 are all ones, 0x2AAA and 0x1555. The completion ring ends at the top of the 48-bit space, and of three descriptor rings two cross a 4 GB line. Two CSI decodes, a HARQ first transmission and its combination on each of three processes, and two encodes have every buffer start inside a 64-byte word, eleven of them across a 4 GB line and one of those across the carry into bit 35. HARQ_STRIDE 0xFFFF_F040 puts the soft block of process 1 across a 4 GB line and two processes numbered in the tens of thousands in the other two groups. Both masters run with random ready and latency, and every other descriptor has noise in address bits 63 to 48. The base registers read back whole, every record, payload, report and soft buffer matches the model, and the invalid-process table stays empty. Every burst must lie above 2^34 and inside a placed buffer, each of bits 47 to 34 must be seen 1 and 0 in each direction of both masters, and every buffer across a 4 GB line must be reached on both sides of it.
     -
     - 48-bit addresses on both masters
   * - ``tb_reset_first_cycle``
     - 32
     - With random ready and latency on both masters, HARQ first transmissions and decode jobs run until a data write burst is half done with data reads open, and an AXI-Lite write and read have been taken and are waiting for their responses. ``rst_n`` is pulled low for 3 cycles, and in a second round, with a HARQ write burst half done, for 1 cycle. No AXI-Lite ready or response is high in reset. In the first cycle with ``rst_n`` high a read of ARB_WEIGHT_LO and a write of ARB_WEIGHT_HI are presented, and ``arready``, ``awready`` and ``wready`` must all be high in that cycle. The read returns the reset value, the write takes effect, every other register holds its reset value, no burst follows for 500 cycles, and HARQ and decode jobs then match the model.
     - reset inside a data and a HARQ write burst with AXI-Lite responses pending, one-cycle reset
     - reset in mid-traffic and an access in the first cycle after it
   * - ``tb_reset_first_post``
     - 32
     - Four rounds with random ready and latency on the data master. The descriptor at ring 0 entry 0 is either being read, its read held at the memory, or in a slot with its LLRs being read when ``rst_n`` goes low for 1 cycle or for 1,000. While ``rst_n`` is low a different job with a tag of its own is written at that entry, and in the first cycle with ``rst_n`` high ring 0 PROD is written to 1 and read in the same cycle, which must return 1. Every other register holds its reset value, ``irq`` stays low and no burst follows for 500 cycles. Ring 0 is then programmed at its old base and enabled without a PROD write, so PROD must still read 1 and CONS and SEQ 0. The new job must complete with its own tag and match the model, and so must a job posted behind it.
     -
     - a descriptor posted in the first cycle after reset, reset held for one cycle and for 1,000
   * - ``tb_reset_error_meet``
     - 32
     - An error response held at the memory and released so that it is on the bus at the first edge of a reset, or taken 1, 2 or 5 edges before it, with resets of 1, 4 and 300 cycles: SLVERR on the LLR read of a decode job, SLVERR on the first soft-buffer write of a HARQ first transmission, DECERR on a descriptor read and SLVERR on a completion record. In the first cycle after reset GLOBAL_ERROR is read, which must return 0, and IRQ_ENABLE is written with all three bits. Every other register holds its reset value, and ``irq`` stays low with no burst for 500 cycles. JOB_SLOTS + 1 decode jobs on the failed job's ring and one other, and a first transmission and a combination on the failed job's process, must then match the model with ERROR and HARQ_INV_FULL enabled and ``irq`` low, and the invalid-process table must be empty.
     -
     - reset during an error response on each master and on a fetch and a record
   * - ``tb_reset_records_open``
     - 32
     - Four decode jobs finish while the write response of the first completion record is held, with COMPLETION enabled and COAL_COUNT 1. The reset comes with the response still held, or with it released so that it is on the bus at the first reset edge or taken 1 or 2 edges before it. In the first cycle after reset CPL_PROD is read, which must return 0, and IRQ_ENABLE is written. Both rings and the completion ring are then programmed at their old bases, over the records written before the reset, which must still be at indices 0 to 3 and name the same queues and sequence numbers as the new jobs. Seven new jobs carry tags of their own. The first record must be written at index 0 and name the new job, ``irq`` must stay low until its write response, and CPL_PROD and IRQ_PENDING must read 1 after it and 7 at the end.
     -
     - reset during a completion write with records in flight
   * - ``tb_reset_abort_decision``
     - 32
     - An ABORT write whose response is left waiting, for a job in a slot (its LLR reads answered 300 to 400 cycles late) and for a job posted under QUIESCE, cut by a reset whose first edge comes 1 cycle after the write was taken, and one cycle later in each further round until two rounds have seen the write response before the reset. In the first cycle after the reset an ABORT of the same queue and sequence number and a read of PENDING_ABORT 0 are presented. The read must find no entry and the abort must be refused, because no ring is enabled. Every other register holds its reset value and no burst follows for 500 cycles. JOB_SLOTS jobs, the first with the aborted job's sequence number, then match the model and leave no pending abort.
     -
     - reset during an abort decision, an abort in the first cycle after reset
   * - ``tb_harq_none``
     - bare 32
     - Every job of ``harq.vec`` completes unsupported, every data write burst has ID 7, and the HARQ master stays idle.
     -
     - HARQ left out of the build
   * - ``tb_encode_cases``
     - 32
     - Every job of ``encode.vec``, ``encode_cases.vec`` and ``random_lanes32_encode.vec`` (every RV with maximum filler, every Qm with G not a multiple of 8, three layers, limited buffer on every RV, Zc 2), input and output at byte offsets 0, 1, 17, 33, 62 and 63, compared bit for bit. Blocks above ``LANES`` end with a descriptor error.
     - ``c_encode_rv*``, ``c_encode_qm*``, ``c_encode_lbrm``, ``c_encode_g_odd``, ``c_encode_out_unaligned``
     - encoder and rate matcher
   * - ``tb_encode_mixed``
     - 32
     - The encode cases and the usable decode cases shuffled, every other job on ring 0 and the rest over random rings, ready at 60 percent and latency up to 48 on both masters.
     - ``c_ring_mixed_ops``
     - mixed traffic
   * - ``tb_random_1`` to ``tb_random_3``
     - 32
     - ``stress.vec`` (``make random-cases``, 18 HARQ chains of two to four transmissions with the RV drawn per transmission, 32 decodes and 16 encodes over both base graphs and every lifting-size set up to Zc 32) three times over, in four rounds on all eight rings of 8 entries, with simulator seeds 11, 23 and 37. Each round draws ARB_MODE, the weights and the ready (55 to 90 percent) and latency (up to 64) of both masters, and draws them again partway through. AXI-Lite accesses keep the driver's random phase order and response delays, with two threads (posting and aborts) sharing the port. About one job in five is aborted right after posting, after a random delay, after its first input read or after its first soft-buffer write, and one in seven gets SLVERR or DECERR on a burst of its LLR, CSI, payload, report or soft-buffer range. A later transmission is posted once the earlier one has passed SEQ, or once it has completed, at random and always where a soft-buffer error or a kill would leave the order of the two open. Once per round QUIESCE is set in mid-traffic, and a job posted under it is aborted. Every record is held to the status its fate allows (the model's, bus error after an error response, aborted after a killed or pending abort, HARQ invalid behind a killed transmission of its process, and behind a first transmission whose record came after the kill of a later transmission of its process), and decoded jobs are compared with the model, soft buffer included unless the next transmission may already have overwritten it. Abort outcomes must agree with the status, pending-aborted and HARQ-invalid jobs move no data and HARQ-invalid jobs report BLOCKS 0, no write to a job's buffers or soft blocks is presented or answered after its record address, the invalid-process table is compared and cleared at the end of every round (a first transmission whose record came after such a kill leaves its process there), nothing is presented for 3,000 cycles under QUIESCE, and every descriptor completes once.
     -
     - random mixed traffic with aborts, bus errors and backpressure
   * - ``tb_random_order``
     - 32
     - The checks of ``tb_random_1`` on a short run with simulator seed 105: one pass of 24 streams in one round, with an abort drawn for about two jobs in five.
     -
     - order of two jobs on one process under random traffic
   * - ``tb_random_reset_1``, ``tb_random_reset_2``
     - 32
     - The traffic and checks of ``tb_random_1`` with simulator seeds 53 and 71, cut by 14 resets placed over the first three of the four rounds (a reset whose port state did not come in its round waits for it in a later one). Two each come while bursts are open on both masters, in the middle of a HARQ write burst, while a descriptor read is open, while a completion record write waits for its response, during an AXI-Lite write, during an AXI-Lite read (both with jobs open) and at a random cycle, each after a random delay of 1,000 to 31,000 cycles. Four resets last one cycle and the others 2 to 32. In the first cycle with ``rst_n`` high a read of a register with a known reset value, a write of a random value to a read-write register, both, or both on the same register are presented, and the read must return the reset value, or the written value when both name one register. The written register must read back the value within its fields, and after it is restored every register must hold its reset value. The memory model drops the open bursts without a response and keeps the memory, including the beats of a write burst it had taken. Jobs whose record was read before the reset are judged up to it. No burst may reach the buffers of a job cut short, and none may be presented before CONTROL.ENABLE is set again on rings and a completion ring at new addresses. A job cut short is posted again without abort or error, from the first transmission of its process when it is a HARQ job, and must match the model with its soft buffer. A transmission not yet posted goes on after the reset when every transmission before it since the last first transmission completed with the model's status, and otherwise its process starts again from the first transmission. The bound checkers hold the reset rules at the ports, and every planned reset must have come. Inside each core, ``a_chan_word_fresh`` of ``uln_core_issue_chk`` fails when the issue takes the channel memory's output word before a decoder read taken since the last reset has reached it.
     - ``c_reset_chan_read``
     - R3 under random traffic, reset in mid-traffic and an access in the first cycle after it
   * - ``tb_random_bare``
     - bare 32
     - The traffic and checks of ``tb_random_1`` with simulator seed 41 on ``stress_bare.vec``, which holds the jobs of ``stress.vec`` as the model expects them from this build. Every HARQ transmission and every encode must complete unsupported, or aborted after a killed or pending abort, with HARQ_INVALID clear and no access to its buffers, while the plain decodes match the model. The build rule of the testbench must give each job the status the model wrote for it. The invalid-process table must stay empty, no payload read (ID 3), coded write (ID 5) or HARQ burst may be presented, and the run must reach unsupported, aborted and bus error.
     -
     - random traffic with the encoder and the combiner left out
   * - ``tb_random_noretry``
     - no retry 32
     - The traffic and checks of ``tb_random_1`` with simulator seed 53 on ``stress_noretry.vec``. Every job with RETRY set must complete unsupported, or aborted after a killed or pending abort, with HARQ_INVALID clear and no access to its buffers, and is posted again with RETRY clear. The model decodes those without the retry, and 11 of them per copy hold a block that the shipped build retries, which must end after its first attempt. In a HARQ chain each refused transmission is posted on the process between its twin and the twin's next transmission, which is posted once the refused job is in a slot. A refused job with a combining twin after it is aborted at once or soon after its copy into a slot. The twins must match the model, which combines them as if the refused job had not been posted, and the invalid-process table must hold only the processes of killed twins. The run must reach a combining twin behind a refused job killed in its slot and one behind a refused job aborted while pending. No record may have RETRY_USED set, and the run must reach unsupported, aborted, bus error and HARQ invalid.
     -
     - random traffic with the retry left out
   * - ``tb_encode_loop``
     - 32
     - Each job of ``encode_loop.vec`` is encoded, its coded bits are read back from memory as +127 for 0 and -127 for 1 and decoded, and the decode must return the payload with every block CRC and the TB CRC passing.
     -
     - end-to-end consistency
   * - ``tb_encode_abort``
     - 32
     - SLVERR on a payload read (ID 3), DECERR on a coded write (ID 5), an abort while the payload is read and one while coded bits are written, each with encode and decode jobs behind it that must match the model.
     - ``g_read3.c_error``, ``g_write5.c_error`` (data), ``c_kill_payload_read``
     - an error fails only its own job, abort of an encode
   * - ``tb_encode_reset``
     - 32
     - Reset while a coded write is open, reset values, no burst for 500 cycles, then encode jobs match the model.
     - ``g_records.c_first_record_after_busy_reset``
     - R3 on the encode path
   * - ``tb_encode_large``
     - 384
     - Every job of ``encode_large.vec`` (A of 3,824 with CRC16 and 3,840 with CRC24A, several blocks on both base graphs), ``encode.vec``, ``multiblock_encode.vec`` and ``random_encode.vec``.
     - ``c_encode_multi_block``, ``c_block_crc``
     - large lifting sizes
   * - ``tb_encode_throughput``
     - 384
     - Eight BG1 Zc 384 encodes of G = 25,344 posted together. Coded bits per cycle between the first and last record response must be at least 32.
     -
     - encoder throughput
   * - ``tb_encode_none``
     - bare 32
     - Every job of ``encode.vec`` and ``encode_cases.vec`` completes unsupported and every data write burst has ID 7.
     -
     - encoder left out of the build
   * - ``tb_cover_regs``
     - 32
     - CONTROL, ARB_MODE, IRQ_ENABLE, CPL_CTRL and the CTRL register of every ring are written with every strobe, then with the byte 0 strobe low (the field must keep its value), with only the byte 0 strobe (the field must change) and with no strobe (nothing changes).
     - ``c_write_without_byte0``
     - byte strobes of byte 0 fields
   * - ``tb_cover_encode``
     - 32
     - Each job of ``cover.vec`` (BG1 encodes of A = 504 and 512, 63 and 64 payload bytes in the last beat, whose 16-bit TB CRC needs another beat) six times at the encode alignments, compared bit for bit.
     - ``c_tb_crc_spill``
     - TB CRC past the last payload beat
   * - ``tb_cover_desc``
     - 32
     - A descriptor with G = 2^21, Qm 8 and two layers, whose symbol count per block is below 2^20 but whose E_r is 2^21, must complete with a descriptor error and no data moved, and a valid job after it must match the model.
     - ``c_rule_e_range``
     - E_r range after the symbol count passes
   * - ``tb_cover_coded_kill``
     - 32
     - A BG1 Zc 32 encode of G = 196,608 (``cover_coded.vec``, 24 KB of coded bits) alone on the data master. Once a coded burst has taken its first W beat the memory model holds WREADY low, the encoder runs on for 3,000 cycles and the job is aborted (outcome killed, status aborted). The same encode then gets SLVERR on its first coded burst, returned 3,000 cycles after the burst's last beat, with WREADY held low from that beat on (status bus error, one block). Four encodes and a decode behind each kill must match the model, and GLOBAL_ERROR reads 0 at the end.
     - ``c_kill_coded_write``, ``g_write5.c_error`` (data)
     - kill of an encode whose coded write waits on the port
   * - ``tb_cover_coded_reset``
     - 32
     - The same encode with WREADY held low in the middle of a coded burst (ID 5), then reset. Reset values with an access in the first cycle after reset, no burst for 500 cycles, then the long encode, four encodes and a decode match the model.
     - ``g_coded.c_reset_in_coded_write``, ``g_records.c_first_record_after_busy_reset``
     - R3 on the encode path
   * - ``tb_spec_slot_limit``
     - 32
     - With the completion ring disabled, JOB_SLOTS plus four jobs over two rings. Fetch must stop at JOB_SLOTS with CPL_PROD at 0, and QUIESCE must not complete while the slots are taken. Once the records are released the quiesce must end with exactly JOB_SLOTS descriptors consumed, and the remaining four complete on resume.
     -
     - job slot limit, quiesce with full slots
   * - ``tb_spec_arb_carry``
     - 32
     - Three weighted rings and one strict ring, with fetch stopped at JOB_SLOTS inside a weighted run. Strict jobs are posted and the weights are changed under the open run. The fetch order must follow the weighted round robin of the specification from some starting pointer, and the run must carry across the weight change and the strict grants.
     -
     - weighted priority shares, strict queues
   * - ``tb_spec_disabled_ring``
     - 32
     - A ring is disabled while its job holds a slot. The job runs on, an abort of a job in a slot of the disabled ring still kills it, an abort of an unposted sequence number is refused, and enabling the ring again restarts CONS and SEQ at 0 and keeps PROD.
     -
     - ring disable with a job in flight
   * - ``tb_spec_fetch_drop``
     - 32
     - A descriptor read held at the memory while its ring is disabled, then a fetch error with more descriptors of the ring in flight. The dropped jobs never complete, every slot is free again afterwards (JOB_SLOTS fetches fill), and the ring starts again from sequence number 0.
     -
     - dropped fetches give back their slots
   * - ``tb_spec_harq_invalid_first``
     - 32
     - Process 26 enters the table through a pending abort. Combining jobs on it with valid fields, MAX_ITER 0, QM 3, TBS 28 and Zc above ``LANES`` all complete HARQ invalid with BLOCKS 0, and HARQ jobs with descriptor errors leave the table unchanged. The entry stays while a first transmission writes its soft buffer and leaves with its record.
     -
     - invalid-process check before the field checks
   * - ``tb_spec_irq_disabled``
     - 32
     - With COAL_COUNT and COAL_TIMER both 0, three records raise IRQ_PENDING to 3 and never set COMPLETION or ``irq``. Setting COAL_COUNT to IRQ_PENDING fires the interrupt, and clearing COMPLETION resets IRQ_PENDING and drops ``irq``.
     -
     - interrupt coalescing thresholds
   * - ``tb_spec_abort_fetch``
     - 32
     - An abort while the descriptor read is open is pending and is consumed when the descriptor is copied into a slot. A sweep then moves the abort across the copy, and every outcome (pending or killed) must give status aborted.
     -
     - abort at the fetch
   * - ``tb_spec_cycles``
     - 32
     - CYCLES of each record is bounded from below and above by port events: the PROD write and the descriptor read address for the fetch request, and the job's last write response and its record address for the commit point. The record address must follow the last write response.
     -
     - CYCLES field
   * - ``tb_spec_harq_wait_kill``
     - 32
     - A combining job waiting for process 28, held by a first transmission with HARQ write responses 3,000 cycles late, is aborted (outcome killed). It must complete aborted and enter the process, and the table must still hold 28 after both records, because the killed job was copied after the holder.
     -
     - abort of a job waiting for its process
   * - ``tb_spec_harq_inv_positions``
     - 32
     - Eight first transmissions killed by read errors fill HARQ_INV_ENTRY 0 to 7 in order. A kill on a process already in the table does not wait, a kill needing an entry waits with GLOBAL_ERROR bit 1 and IRQ_STATUS.HARQ_INV_FULL set again every cycle, the freed position takes it, cleared positions read 0 and the lowest free position is taken next.
     -
     - invalid-process table positions, table full
   * - ``tb_spec_harq_ring_wait``
     - 32
     - A combining job waits for process 90 behind a slow first transmission, with three jobs behind it in its ring and one job in another ring. The jobs behind it must read their input after it, and the job of the other ring before it.
     -
     - ring order behind a waiting HARQ job
   * - ``tb_spec_abort_write_held``
     - 32
     - The response of a payload write is held and the job is aborted (outcome killed). Its record must not be written until the held response is returned, and its address must follow that response.
     -
     - abort with a payload write open
   * - ``tb_spec_harq_wait_order``
     - 32
     - A combining job and then a first transmission on process 96 both wait for a slow holder. They must read their input in the order in which they were copied into slots.
     -
     - order of jobs waiting on one process
   * - ``tb_spec_min_rings``
     - 32
     - Sixteen jobs over four descriptor rings of two entries and a completion ring of two entries, with ready at 80 percent and latency up to 16. Every job completes, and CONS, SEQ, CPL_PROD and IRQ_PENDING end at their wrapped values.
     -
     - rings of the smallest size
   * - ``tb_spec_harq_opcode_order``
     - 32
     - Process 40 enters the table through a read-error kill. Combining jobs on it with OPCODE 0 and 3, and a first transmission with OPCODE 3, complete with descriptor error, BLOCKS 0 and HARQ_INVALID clear, while combining jobs with a valid OPCODE complete HARQ invalid with BLOCKS 0. HARQ jobs with MAX_ITER 0, QM 3 or TBS 28, on process 40 and on process 41, complete with descriptor error and HARQ_INVALID clear, the table holds only 40 afterwards, and a later combining job on 40 still completes HARQ invalid.
     -
     - OPCODE check before the invalid-process check, descriptor errors of HARQ jobs
   * - ``tb_spec_abort_finished``
     - 32
     - A decode job has written its payload and reports and every response has returned while its record waits, first with CPL_CTRL.ENABLE clear and then with the completion ring full. Each abort must answer killed, and each record must carry status aborted, BLOCKS 0 or C, and BLOCKS_FAILED, TB_CRC_OK, ITER_MAX and ITER_TOTAL zero, although the model's results are non-zero. A first transmission on process 120 aborted after its last soft-buffer response must complete with HARQ_INVALID set and enter the process, and a combining job waiting for the process completes HARQ invalid.
     -
     - abort of a finished job whose record waits
   * - ``tb_spec_record_hold``
     - 32
     - The write response of the first completion record is held while a second job finishes. CPL_PROD, IRQ_PENDING and IRQ_STATUS.COMPLETION stay 0, ``irq`` stays low and STATUS.IDLE clear, also under QUIESCE, and an abort of the first job is refused. Both records count once the response returns. With a completion ring of four, CPL_CONS held and the first record answered with SLVERR, at most three records may be issued, and after the error CPL_PROD and IRQ_PENDING stay 0 and no record address follows for 20,000 cycles.
     -
     - a completion record and CPL_PROD and the interrupt, records behind an open one
   * - ``tb_spec_quiesce_fetch``
     - 32
     - QUIESCE is set while a descriptor read is held at the memory. STATUS shows neither IDLE nor QUIESCED until the read returns, the job then completes once against the model, and a job posted under QUIESCE is not fetched. A held descriptor read whose ring is disabled under QUIESCE keeps STATUS.IDLE clear until its data returns, the dropped job never completes and an abort of it is refused, CONS stays 0, and the ring restarts at sequence number 0.
     -
     - quiesce with a descriptor fetch in flight
   * - ``tb_spec_reset_state``
     - 32
     - Reset for 3 cycles with process 110 in the invalid-process table, a first transmission on process 111 with its HARQ writes open and a combining job waiting for it, two pending aborts on ring 3, a fetch error on ring 5 and an unacknowledged record under a COAL_TIMER of 1,000,000. A read of HARQ_INV_STATUS and a write of IRQ_ENABLE presented in the first cycle with ``rst_n`` high must both be taken in that cycle, the read returns 0, every register holds its reset value, and a COAL_TIMER of 400 raises no interrupt. Jobs with sequence numbers 0 and 1 on ring 3 then decode, combining jobs on processes 110 and 111 over soft buffers loaded by the testbench match the model, and ring 5 runs.
     -
     - no job state survives a reset, an access in the first cycle after it
   * - ``tb_spec_enable_rewrite``
     - 32
     - After three jobs, ENABLE is written again to ring 0's CTRL, to CONTROL and to CPL_CTRL, PROD is written with its own value, and CONTROL.ENABLE is cleared and set. CONS, SEQ, PROD and CPL_PROD keep their values, no descriptor is read, and the next job takes index and sequence number 3. A pending abort stays in PENDING_ABORT through writes of its ring's CTRL and of CONTROL, and its job completes aborted without reading its input.
     -
     - ring restart only when ENABLE goes from 0 to 1
   * - ``tb_meet_offsets``
     - 32
     - Six rounds of one job from ``numerics_offsets_regs.vec`` or ``numerics_offsets.vec`` (BG1 and BG2, with and without retry) whose first LLR read is held at the memory while OFFSET_BG1 and OFFSET_BG2 are written from 31/0 and 0/31 to 2/3 and 3/2, or back. Each held job must match the vector made with the registers it was dispatched under, retry included, and a job posted after the write the vector made with the new values. Every held job decodes differently under the other setting.
     -
     - OFFSET_BG1 and OFFSET_BG2 read once at dispatch
   * - ``tb_meet_write_read``
     - 32
     - A write and a read presented in one cycle where the write changes the register read: ABORT and ABORT_STATUS for pending, refused, pending again and killed outcomes, a write of 1 to IRQ_STATUS.COMPLETION and IRQ_PENDING or IRQ_STATUS, a write of 1 to a ring's FETCH_ERROR and GLOBAL_ERROR and the other way round, a ring's CTRL.ENABLE from 0 to 1 and its SEQ, CONS and PENDING_ABORT entry, and HARQ_INV_CLEAR and HARQ_INV_STATUS or HARQ_INV_ENTRY. A read taken in or after the write's cycle must return the state after the write. The disable must keep the pending abort until the ring is enabled again, every pair must be judged, and at least one pair must be taken in one cycle.
     -
     - write before read in one cycle, across registers
   * - ``tb_meet_irq_ack``
     - 32
     - With COAL_COUNT 3 and two records, writes of 1 to ERROR and HARQ_INV_FULL and a write of COMPLETION with no strobe leave IRQ_PENDING at 2, a write of 1 to COMPLETION while it is clear sets it to 0, and the interrupt then needs three new records. With COAL_TIMER 2,000 an acknowledgement 600 cycles after a record moves the interrupt to 2,000 to 2,016 cycles after the next record. COAL_TIMER 1,000 written 3,000 cycles after a record with both triggers off raises ``irq`` within 16 cycles of the write, and COAL_TIMER raised from 400 to 1,500 or lowered from 3,000 to 500 while a record waits gives ``irq`` 1,500 or 500 to 16 cycles more after that record.
     -
     - coalescing registers written while completions wait
   * - ``tb_meet_irq_record``
     - 32
     - With COAL_COUNT 1 and a record pending, a write of 1 to IRQ_STATUS.COMPLETION is swept in single cycles over the held write response of the next record. IRQ_PENDING must end at 0 or 1, COMPLETION and ``irq`` must follow it, the outcome must change once over the sweep from 0 (record before the write) to 1, and both must be reached. The ports cannot show the cycle in which the two meet, which ``fe_irq_ack_meet`` places.
     -
     - acknowledgement and a record's write response
   * - ``tb_meet_fetch_error``
     - 32
     - Under QUIESCE three jobs are posted on ring 2 and the first is aborted (pending), then its descriptor read fails. CONS and SEQ stay 0, the pending entry stays, aborts of the first two jobs answer pending and one of an unposted number refused, and a job on ring 3 completes. After the clear both jobs complete aborted without moving data, the third matches the model and no entry is left. A write of 1 to ring 1's FETCH_ERROR is then swept in single cycles over a held descriptor read error. Both views of the bit and IRQ_STATUS.ERROR must agree, a set bit must keep the ring from reading descriptors, a clear one must let it read the descriptor again, the outcome must change once from set to clear, and every job completes once.
     -
     - abort of a job whose fetch failed, clear of FETCH_ERROR against the error
   * - ``tb_meet_cpl_disable``
     - 32
     - A record's write response is held and CPL_CTRL.ENABLE is cleared. An abort of its job is refused, and a second job finishes. On release CPL_PROD, IRQ_PENDING, COMPLETION and ``irq`` must move over the record in flight, the second record must not be issued for 5,000 cycles, and it follows once ENABLE is set.
     -
     - completion ring disabled with a record in flight
   * - ``tb_meet_ring_reuse``
     - 32
     - The ring entry of a combining job waiting for process 98, of a job whose first LLR read is held and of a finished job whose record waits for CPL_CTRL.ENABLE is overwritten, once CONS has passed it, with an OPCODE 0 descriptor of another tag whose addresses point into the guarded region. Each job must complete as first posted, the waiting job against the model with its soft buffer, and no burst may read the entry again.
     -
     - ring entry free once CONS has passed it
   * - ``tb_meet_control_fetch``
     - 32
     - A descriptor read of ring 0 is held at the memory and CONTROL.ENABLE is cleared. Once released, the descriptor must be copied (CONS and SEQ 1) and its job must complete against the model with CONTROL.ENABLE still clear. A job posted on ring 1 meanwhile must not be read for 3,000 cycles, and it completes once CONTROL.ENABLE is set again.
     -
     - CONTROL.ENABLE cleared with a descriptor read in flight
   * - ``tb_meet_disable_aborts``
     - 32
     - Under QUIESCE two of three jobs on ring 4 are aborted (pending) and ring 4 is disabled. Both entries must stay in PENDING_ABORT, aborts of a pending and of a posted number on ring 4 must be refused, and of three aborts on ring 5 the first two must be pending and the third refused, because the kept entries fill the table. After ring 4 is enabled again its entries must be gone and ring 5's kept, the third abort on ring 5 must now be pending, a new job on ring 4 must take sequence number 0 and complete against the model, and the three jobs of ring 5 complete aborted without moving data.
     -
     - pending aborts of a disabled ring
   * - ``tb_meet_arb_switch``
     - 32
     - Two rounds as in ``tb_spec_arb_carry``, on rings 1 to 3 with the records held so that fetch stops at JOB_SLOTS in the middle of a weighted run. In the first, with weights 3, 6 and 3, queue 2 is made strict five grants into its run. In the second, with weights of 3, queue 3 is made strict and weighted again two grants into its run. The fetch order after the records are released must follow the arbitration rule of the interface chapter from every pointer state that gives the first eight reads: queue 2 first as a strict queue and then queue 3 starting a run, and queue 3 finishing its run of three.
     -
     - ARB_MODE written in the middle of a weighted run
   * - ``tb_meet_restart_slot``
     - 32
     - With CPL_CTRL.ENABLE clear a job of ring 2 finishes and waits in its slot, and the ring is disabled, PROD set to 0 and the ring enabled again. CONS and SEQ must read 0, the next job must take SEQ 0 at index 0, and the entry must be read exactly twice for the two posts. Once CPL_CTRL.ENABLE is set, both records must name queue 2 and SEQ 0 with different tags, each job must complete against the model, and CPL_PROD must stop after the two records.
     -
     - a ring restarted with a job of it in a slot
   * - ``tb_meet_split_write``
     - 32
     - Fourteen writes of ARB_WEIGHT_LO with AW and W taken four cycles apart, AW first and W first, each with a read of the register issued 0 to 6 cycles after the first handshake. A read whose handshake comes before the later of AW and W must return the old value, one in or after it the new value, and reads on both sides must occur.
     -
     - a write arriving with the later of its AW and W handshakes
   * - ``tb_spec_build_bare``
     - bare 32
     - CAPABILITY against the field positions of the register table, reset values, and fetch stopping at JOB_SLOTS with CPL_CTRL.ENABLE clear. Encode and HARQ descriptors complete unsupported also with QM 3, TBS 0 or 28 or MAX_ITER 0, and with a descriptor error when OPCODE is 0. Then every job of ``lanes32.vec`` and ``encode.vec``.
     -
     - build parameters in CAPABILITY, features left out
   * - ``tb_spec_build_noretry``
     - no retry 32
     - The checks of ``tb_spec_build_bare`` for RETRY descriptors on the build without retry and with JOB_SLOTS 3, with Zc above ``LANES`` and OPCODE 3 as well. With process 130 in the invalid-process table, a combining job and a first transmission with RETRY on it and a combining job with RETRY on another process complete unsupported with HARQ_INVALID clear, and the table keeps 130. Then every job of ``lanes32.vec``.
     -
     - retry left out, JOB_SLOTS below 8
   * - ``tb_refused_harq``
     - no retry 32
     - HARQ jobs with RETRY set, which this build refuses, on processes whose soft buffer the testbench has loaded with the model's buffer after the failing first transmission of process 1 of ``harq.vec``. The refused jobs take the process 10 vectors, whose Ncb of 1,980 is above the 1,056 of the process 1 jobs. A refused combining job with the combining job of process 1 behind it in one ring, a refused first transmission with the combining job posted on another ring once the refused job is in its slot, and both refused kinds ahead of one combining job with random ready and latency (70 percent and up to 32 cycles on the data master, 60 percent and up to 40 on the HARQ master). Every refused job completes unsupported with HARQ_INVALID clear and moves no data. No HARQ burst may reach the process before the combining job's descriptor response or outside its soft blocks, and the combining job must match the model, soft buffer included (the first transmission of process 1 fails alone and the combination passes). With quiet ports, the combining job's first LLR read may trail the later of its descriptor response and the refused job's record address by at most the latency the same job showed alone on another process plus 64 cycles. Simulator seed 61, watchdog 500,000 cycles.
     -
     - a job refused as unsupported never touches the soft buffer or holds its process
   * - ``tb_refused_harq_kill``
     - no retry 32
     - Refused HARQ jobs killed before their record is issued, each followed by the combining job of process 1 over a loaded buffer. A refused combining job is killed in its slot with CPL_CTRL.ENABLE clear and its combining job already behind it in the ring, a refused first transmission is killed the same way before a combining job is posted on another ring, and a refused combining job is aborted while pending under QUIESCE with its combining job right behind it. Each abort must answer killed or pending, each refused job completes aborted with HARQ_INVALID clear and moves no data, the invalid-process table stays empty (read also right after the kill, while the record waits), and every combining job matches the model. Then eight LLR read errors fill the table, and a refused combining job killed in its slot and a refused first transmission aborted while pending must complete within 20,000 cycles of CPL_CTRL.ENABLE being set, with GLOBAL_ERROR bit 1 and IRQ_STATUS.HARQ_INV_FULL clear and the table unchanged. Simulator seed 67, watchdog 500,000 cycles.
     -
     - a kill of a job refused as unsupported never enters its process and needs no table entry
   * - ``tb_refused_harq_between``
     - no retry 32
     - The pair of process 10 of ``harq.vec`` on three processes, with a refused job between the first transmission (status OK) and the combining job: a refused combining job in the ring of both, a refused first transmission on another ring, in its slot before the combining job is posted, and, with the random ready and latency of ``tb_refused_harq``, a refused combining job aborted while pending under QUIESCE. The combining job must match the model, soft buffer included, so it combines against the first transmission's buffer alone. No HARQ burst may reach the process between the first transmission's record address and the combining job's descriptor response, nor outside the combining job's soft blocks, and the table must stay empty. Simulator seed 73, watchdog 500,000 cycles.
     -
     - a later job on the process is treated as if the refused job had never been posted

Meeting points
--------------

Every place where the interface chapter lets two requests meet on one
register, ring entry, process or bus address is tested as listed below. The
ports show the order of two events but not the cycle in which they reach the
state they share, because the interface chapter gives no latency from a bus
response or a register write to that state. The top-level tests therefore
check each outcome by order and the consistency of the registers around it,
and the ``fe_*_meet`` and ``harq_lock_meet`` unit tests place the same-cycle
cases.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Tests
   * - a register write and a read in one cycle
     - ``tb_regs`` (one register), ``tb_meet_write_read`` (a write that changes the register read), ``tb_random_reset_1`` and ``tb_random_reset_2`` (first cycle after reset), ``fe_unit``
   * - an error that sets a bit of GLOBAL_ERROR or a ring's STATUS and a write of 1 to it
     - ``fe_error_clear_meet``, ``tb_meet_fetch_error`` (order at the ports)
   * - a write of 1 to GLOBAL_ERROR bit 1 or IRQ_STATUS.HARQ_INV_FULL and a record waiting for an entry
     - ``fe_harq_full_clear_meet``, ``tb_spec_harq_inv_positions``, ``tb_harq_inv_full``
   * - an OFFSET_BG1 or OFFSET_BG2 write and a job's dispatch
     - ``tb_meet_offsets`` (not in one cycle, and not for a job copied before the write and dispatched after it)
   * - HARQ_BASE or HARQ_STRIDE written while a HARQ job runs
     - not tested, the interface chapter makes it a software rule
   * - HARQ_FORMAT written while a HARQ job is pending or in a slot
     - not tested, the interface chapter makes it a software rule and lets either value be used. ``tb_compand_format_change`` changes it under the rule.
   * - a ring's CTRL.ENABLE and its fetches, slots and pending aborts
     - ``tb_spec_disabled_ring``, ``tb_spec_fetch_drop``, ``tb_spec_quiesce_fetch``, ``tb_spec_enable_rewrite``, ``tb_abort``, ``tb_meet_write_read``, ``tb_meet_disable_aborts``
   * - CONTROL.ENABLE cleared or QUIESCE set with a descriptor read in flight
     - ``tb_meet_control_fetch``, ``tb_spec_quiesce_fetch``
   * - a ring restarted with a job of it in a slot
     - ``tb_meet_restart_slot``
   * - PROD moved backwards or to SIZE or above, ring or completion BASE and SIZE written while in use
     - not tested, the interface chapter makes them software rules
   * - an ARB_MODE write and a weighted run
     - ``tb_meet_arb_switch``
   * - an ARB_WEIGHT write and a weighted run
     - ``tb_spec_arb_carry``
   * - a ring entry and CONS
     - ``tb_meet_ring_reuse``, ``tb_spec_min_rings``
   * - a full completion ring and a CPL_CONS write
     - ``tb_cpl_full``, ``tb_spec_record_hold``, ``tb_spec_min_rings``, ``fe_cpl_cons_meet``
   * - CPL_CTRL.ENABLE and the records
     - ``tb_cpl_full`` (records wait), ``tb_meet_cpl_disable`` (record in flight, CPL_PROD kept when ENABLE is set again), ``tb_spec_abort_finished``
   * - a record, CPL_PROD and the interrupt
     - ``tb_spec_record_hold``, ``tb_spec_cycles``
   * - a write of 1 to IRQ_STATUS.COMPLETION and a record's write response
     - ``fe_irq_ack_meet``, ``tb_meet_irq_record``
   * - COAL_COUNT, COAL_TIMER and the acknowledgement against waiting completions
     - ``tb_irq``, ``tb_spec_irq_disabled``, ``tb_irq_saturation``, ``tb_meet_irq_ack`` (COAL_TIMER set after a wait counted with the timer off)
   * - an abort and its job's descriptor fetch
     - ``tb_spec_abort_fetch``, ``fe_abort_copy_meet``, ``tb_meet_fetch_error`` (failed fetch)
   * - an abort and its job in a slot, with a write open, finished or waiting for its process
     - ``tb_abort``, ``tb_spec_abort_write_held``, ``tb_spec_abort_finished``, ``tb_spec_harq_wait_kill``, ``tb_kill_multiblock``, ``tb_cores_kill``
   * - an abort and its job's completion write
     - ``tb_abort_race``, ``fe_abort_commit_meet``, ``tb_spec_record_hold``, ``tb_meet_cpl_disable``
   * - an abort and an error response of the same job
     - ``tb_abort_error_llr``, ``tb_abort_error_llr_beats``, ``tb_abort_error_payload``, ``tb_abort_error_harq_read``, ``tb_abort_error_harq_write``, ``tb_abort_error_cycle``, ``fe_abort_error_meet``
   * - an ABORT write and a read of ABORT_STATUS
     - ``tb_meet_write_read``
   * - an abort naming a sequence number whose ring index was reused, or across the wrap
     - ``tb_r13_reuse``, ``tb_r13_old_in_slot``, ``tb_seq_wrap``
   * - two jobs on one HARQ process
     - ``tb_harq_lock``, ``tb_spec_harq_wait_order``, ``tb_spec_harq_ring_wait``, ``tb_harq_record_window``, ``tb_harq_kill_window``, ``tb_harq_pending_abort`` and its variants, ``uln_harq_hold_chk``, ``formal_harq_lock``
   * - a HARQ_INV_CLEAR write and a kill that enters the same process
     - ``fe_harq_clear_meet``, ``harq_lock_meet``
   * - read and write error responses of one slot in one cycle
     - ``tb_rw_error_cycle``
   * - blocks of one job on two cores
     - ``tb_multiblock``, ``tb_cores_order``
   * - completions of different jobs
     - ``tb_cores_queues``, ``tb_random_1`` to ``tb_random_3`` (order free, not placed in one cycle)
   * - a job's data writes and its completion record
     - ``tb_spec_cycles``, ``tb_spec_abort_write_held``
   * - reset and a register access
     - ``tb_reset_first_cycle``, ``tb_spec_reset_state``, ``tb_random_reset_1``, ``tb_random_reset_2``

Unit tests of the core and the combiner
---------------------------------------

These benches drive one unit through its own ports and take their expected
values from the bit-true model or from a reference written in the bench from
the channel bank rules of the numerics chapter and the two-core section of
the architecture chapter. Each is run with ``make run-<test>``.

The channel memory bench instantiates ``uln_chan_mem`` for two cores with
decoder read latencies of 2 and 3, at 32 and at 384 lanes side by side. The
fill and combine ports are each fanned out to both cores as at the top level.
The reference keeps every column of the four banks. A load-port read returns
the column as it was before a write in the same cycle and after every
earlier write, and the memory of the core not addressed must return zero.
A decoder read returns +127 on the lanes from ``rd_lo`` up to ``rd_hi``, 0
on the other lanes when ``rd_written`` is clear, and the stored value
otherwise. Bank contents are taken as unknown after a reset until written
again.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``core_lanes32``
     - The blocks of ``lanes32.blk`` on a 32-lane core, against the model's hard decisions, iteration counts and flags, with a killed copy of block 5, a copy of block 20 killed at its start, and results held back 500 cycles.
   * - ``core_bg1_z384``
     - The blocks of ``large.blk`` on a 384-lane core, then the first one again at 8 iterations without early termination for the cycle count.
   * - ``chan_mem_unit``
     - Every column of every bank loaded through both load ports at once. Then on each port, core and bank a column read and written in every cycle, written and read in the next cycle, written twice and read, and read while its neighbour is written. Both load ports and both decoders busy on four different banks, with the fill and combine ports on one column of two banks of one core. A bank passed from the fill port to the combine port and on to the decoder in the first cycle each may use it (two cycles after the last write), and back to the fill port in the cycle after the last decoder read. 6,000 cycles of random traffic in which each bank goes from free to the fill port, to the combine port or straight on, to its decoder and back, with random columns, filler bounds and ``rd_written``. Between its two halves, a reset after 40 cycles of the same traffic, with accesses on both load ports and both decoders in the first cycle after it and every bank loaded again. Finally, with assertions switched off, the clashes on one bank: both load ports writing one column or two, both reading, and the fill port reading or writing beside a decoder read. The fill write must land and the fill read must return its column. The other access of a clash is not checked.
   * - ``chan_mem_clash``
     - One run per clash, each of which must be stopped by the named assertion of the bound checker: a fill and a combine read or write on one bank (``a_fill_comb_clash``), a fill read or write beside a decoder read (``a_bank_read_clash``, ``a_bank_written_while_read``), a decoder read of the bank a fill or combine write lands in (``a_bank_landing_while_read``), and a read of one load port on the bank the other one's write lands in (``a_fill_comb_clash``).
   * - ``chan_mem_clash_comb``
     - A combine read, and a combine write, beside a decoder read of the same bank, each of which must be stopped by the bound checker (``a_comb_read_clash``, ``a_comb_written_while_read``).
   * - ``harq_unit``
     - The combiner with the data mover and the channel memories of both cores, against cases of the model from ``gen_harq_unit.py`` at 32 and 384 lanes. After each block the bank is read back column by column and compared with the model's combined values, and every soft buffer byte of the memory window is compared after each scenario. A column that differs is reported with its first differing lane as two 8-bit signed values. First and combining passes run in formats 0, 1 and 2 at Zc 2, 3, 5, 7 and 15, at Zc 64 and 384 on the 384-lane build, and at a limited-buffer Ncb that is not a multiple of Zc, with the format and S set in the block parameters. Every read and write request is checked per column for its address (block at r S, column at j B(Zc)), its length B(L) and its slot.
   * - ``compand_unit``
     - ``uln_harq_expand`` and ``uln_harq_compress`` in formats 0, 1 and 2, against the model's ``expand`` and ``compress``. Every 8-bit input of each module is applied, so the ignored high bits of a code are exercised as well, and the high bits of every code output must be zero.

Other unit tests
----------------

These benches and checks also run under ``make test``, each with
``make run-<test>``. The proofs that ``make test`` runs (``formal_*``) are
listed in the formal chapter. Their expected values come from the bit-true model, a
reference in the bench written from the numerics chapter, or a fresh run of
a generator.

.. list-table::
   :header-rows: 1

   * - Test
     - Unit
     - Stimulus and checks
   * - ``fe_unit``
     - job front end
     - Register access, ring fetch in arbitration order, dispatch and completion records against the posted jobs, aborts, HARQ ownership and the invalid-process table, with models of the memory, the write engine and the pipeline. An access in the first cycle after reset, and a read arriving with a write returns the written value.
   * - ``fe_harq_clear_meet``
     - job front end
     - A first transmission on process 40 is killed while a combining job waits for the process, and a HARQ_INV_CLEAR of 40 is placed from 3 cycles before to 4 cycles after the cycle in which the kill's table update would land, first with 40 out of the table and then with 40 already in it. The cycles are taken at the ports of ``uln_harq_lock`` (probe), where the delays of a kill and of a clear alone are measured first. The process must stay in the table, and the combining job must complete HARQ invalid, unless the clear lands after the entry, and then the table must be empty. The front end moves the commit behind a clear that arrives with it, so the two never land in one cycle here.
   * - ``harq_lock_meet``
     - job table and HARQ lock
     - The same meeting with ``uln_job_table`` and ``uln_harq_lock`` driven on their own, the commit and the clear placed 2 cycles either side of one landing cycle, with the process out of the table and already in it. The process must stay in the table unless the clear lands after the entry, and the waiting combining job must not be dispatched while it is in the table. In a second trial a combining job waits behind a dispatched first transmission, and a job on the process aborted while pending is copied after it. The combining job must be neither dispatched nor rejected after the first transmission's record while the aborted job's record is not issued, and must then complete HARQ invalid with the process in the table. Further trials commit a job copied after a dispatched first transmission ahead of it, killed while waiting or aborted while pending, as a first transmission and as a combining job. The holder's OK record must leave the process in the table, and a combining job posted next, or copied between the two, must be rejected. The same holds for two first transmissions ahead of the killed job, while a third copied after it into a reused slot removes the process, as does a first transmission copied after a killed combining job. The killed job's commit and the holder's are also placed in consecutive cycles, in both orders.
   * - ``fe_irq_ack_meet``
     - job front end
     - A write of 1 to IRQ_STATUS.COMPLETION placed from 2 cycles before to 2 cycles after a record's write response reaches ``uln_irq_coalesce`` (probe), with one completion already pending. With COAL_COUNT 1, a record in or after the acknowledgement's cycle must leave IRQ_PENDING 1, COMPLETION and ``irq`` set, and an earlier one none of them. With the count trigger off and COAL_TIMER 60, COMPLETION must rise as long after that record as after a record that meets nothing.
   * - ``fe_error_clear_meet``
     - job front end
     - A write of 1 to GLOBAL_ERROR bit 0 swept in single cycles over a completion record's SLVERR response, and writes of 1 to a ring's STATUS.FETCH_ERROR and to its GLOBAL_ERROR queue bit swept over a descriptor read error, from reset each time. The event, the write and the bit are taken at the ports of ``uln_completion`` and ``uln_ring_fetch`` (probe), and a first step with the write far after the event measures how long each takes to show at the bit. A write that takes effect in or before the cycle in which the bit is set must leave it set, with ``irq`` (ERROR enabled), to the end of the step. A later one must find the bit set from the event on and clear it exactly as it takes effect. Every placement from 2 cycles before to 2 cycles after the set must be reached.
   * - ``fe_abort_commit_meet``
     - job front end
     - An ABORT write swept in single cycles over the end and the commit of a running job, whose end is held and released at a fixed cycle. A killed answer must give one record with status aborted and a refused answer one record with the job's own result, and the sweep must give both.
   * - ``fe_abort_copy_meet``
     - job front end
     - An ABORT write placed in single cycles from 6 cycles before to 3 cycles after the copy of its job's descriptor into a slot, as the copy lands at ``uln_job_table`` (probe) when nothing meets it, with the descriptor read held and released at a fixed cycle. An abort landing at the table 3 or more cycles before the copy must be pending, one landing after the copy's cycle must be killed, and the others may be either, but none may be refused. The job must complete once with status aborted, without dispatch when pending, and leave no PENDING_ABORT entry, and the job after it must complete normally. The front end holds the copy behind an abort that lands up to 3 cycles before it, so those placements land 4 cycles before the copy.
   * - ``fe_abort_error_meet``
     - job front end
     - An ABORT write of a running job and a ``slot_bus_error`` pulse of its slot, placed so that the write arrives from 7 cycles before to 6 cycles after the error response's handshake, which is taken to lie two cycles before the pulse as the data mover gives it. Every abort must answer killed, and the job must complete aborted when the write arrives in or before the handshake's cycle and with bus error when it arrives later.
   * - ``fe_harq_full_clear_meet``
     - job front end
     - With the invalid-process table full, a killed HARQ job's record waits for an entry, and a first transmission on a process in the table is released at a fixed cycle so its completion frees the entry. A write of 1 to GLOBAL_ERROR bit 1, and in a second sweep to IRQ_STATUS.HARQ_INV_FULL, is placed from 3 cycles before to 6 cycles after the waiting record's request on ``cpl_wr``, and lands at ``uln_harq_lock`` or ``uln_irq_coalesce`` (probe). Landing before the request, the write must leave the bit set to the end of the step, and landing in the request's cycle or later it must clear the bit exactly as it lands. The record must be issued once, enter its process, and the table must hold the expected processes.
   * - ``fe_cpl_cons_meet``
     - job front end
     - A completion ring of 4 holds 3 unconsumed records, the last one still waiting for its write response in the second variant, and two ended jobs are held. Software consumes the oldest record and its CPL_CONS write is placed from 4 cycles before to 4 cycles after the first cycle in which a held record is a candidate at ``uln_completion`` with its slot idle (probe). Either order is allowed. Exactly one record must be issued, no earlier than the CONS change and at most 20 cycles after both, the other must wait for the next write, no record may be issued over an unconsumed one or into a full ring (a monitor at the register slave and ``cpl_wr``), and every record must arrive once with its job's result.
   * - ``dma_unit``
     - data mover
     - Random traffic on every client in its own region against reference bytes, error responses on chosen pages, a kill of one slot with its requests queued while the other slots run, and reset in mid-traffic with a read and a write in the first cycle after it. The deepest use of the outstanding burst limit is reported.
   * - ``seg_calc_unit``
     - segmentation
     - Block tokens and parameters against cases computed with py3gpp's segmentation, in builds with and without the encoder and the combiner, and kills while the parameters are computed. In each format, S in every block's parameters and the C S check are compared with S computed column by column in ``seg_cases.py``, apart from the model, with HARQ_STRIDE equal to C S and one 64-byte step below it.
   * - ``seg_chain_unit``
     - segmentation to concatenation
     - Jobs from the case file through segmentation, sequencer and concatenator with stand-ins for the input path and the cores, kills at five stages, and the concatenator's payload rate.
   * - ``seg_crc_unit``
     - CRC
     - The CRC24A and CRC16 engines against a bit-serial reference, over lengths around whole chunks and random lengths.
   * - ``done_arb_unit``
     - job result merge
     - An encode and a decode result one cycle apart with the sink held back, then random rates. Every result taken is the oldest of exactly one source, and neither source waits through two grants to the other.
   * - ``rr_unit``
     - input path
     - Every block of its case set with random latency, backpressure and error flags, the hand-worked repetition cases, reset with blocks in flight and a command in the first cycle after it, and the fill times in the architecture chapter.
   * - ``datapath_shifter``
     - cyclic shifter
     - Every lifting size up to the lanes, set by set as the code sizes file lists them, and arbitrary sizes, with size and shift changing on every column, for each stage count.
   * - ``datapath_cnu``
     - minimum search and update
     - Layers of uniform, corner, tied, first-sweep and large values against the reference arithmetic of the numerics chapter, and its worked example.
   * - ``datapath_chan``
     - channel memory
     - Fill and decoder traffic on both cores against reference banks, with the combine port idle.
   * - ``enc_core_unit``
     - encoder core
     - Model codewords loaded and read back in random column order with stalls and long holds on both sides, reset in mid-load, mid-encode and while a block is held, and the cycle figures in the architecture chapter.
   * - ``encpath_unit``
     - encode path
     - Coded bits and block parameters against the model with random memory latency and backpressure, kills and error responses, reset in mid-traffic with a token in the first cycle after it, and the throughput cases.
   * - ``model_check``
     - bit-true model
     - The model's CRCs, segmentation, rate matching, rate recovery and decoding against py3gpp, and its limited buffer, HARQ combining, accumulation order and the worked examples of the numerics chapter against values computed directly in the check.
   * - ``model_spec``
     - bit-true model against the numerics chapter
     - The model's functions against a restatement of the numerics chapter written from the text alone (``dv/spec/numerics.py``), on fixed seeds in about 30 s of processor time. The front end takes every input byte at every SCALE value, and every input byte against every CSI byte at 256 scales and on 2^21 random triples. The check-node update takes every APP and old message of one edge against five partners and triples of Q near 0 and 31 at every offset, and random layers of degree 3 to 19, each also against a min-sum without compressed storage. Segmentation, Ncb, k0 and E_r are compared for every A up to 24,000 and random sizes, and 304 blocks go through rate recovery, HARQ combining and active layers, with heavy repetition. Every stored soft value meets every single-LLR value in the combine. The decoder runs alone at every lifting size up to 16 on both base graphs, and 90 small jobs and two two-block jobs run end to end with early termination, retry, register and descriptor offsets, CSI, limited buffers and HARQ pairs. The worked examples of the numerics chapter are checked against the restatement.
   * - ``model_spec_harq_ncb``
     - bit-true model against the numerics chapter
     - A first transmission with the full buffer (BG1, A = 600, Ncb = 1,848) followed on the same process by a combining job with a limited buffer (TBS_LBRM = 1,200, Ncb = 1,800). The combination must read the soft bytes the first job wrote at the offsets of the interface chapter.
   * - ``model_compand``
     - bit-true model against the numerics and interface chapters
     - The model's ``expand`` and ``compress`` on every code and every 8-bit value of each format against the segment tables and the rounding rule restated in the check, with both properties, the unused pattern and format 0 as the identity. ``column_bytes``, ``block_bytes``, ``soft_stride``, ``pack`` and ``unpack`` against the layout restated from the interface chapter, for every Zc up to 384 with Ncb a multiple of Zc and not, and the worked example. Packing writes the unused high bits as zero, unpacking ignores them, and unpacking a packed block gives the expanded codes of its values.
   * - ``model_ratematch_ref``
     - bit-true model against TS 38.212
     - The model's CRCs, segmentation, Ncb, k0, E_r, bit selection, bit interleaving and rate recovery against a restatement of TS 38.212 clauses 5.1, 5.2.2 and 5.4.2 written without the model's code (``dv/spec/ratematch_ref.py``), in about 20 s. Block parameters are compared for every A up to 24,000, on both sides of every step of C up to 153 blocks and at random sizes, and Ncb and k0 for random TBS_LBRM up to 2^32. Every lifting size is taken with one block of the most and of the least filler, except BG2 Zc 2, which no A reaches. BG2 Zc 3, 5, 9 and 13 need an A that is not a whole number of bytes. Each block runs with the full buffer and with limited buffers ending one position past the filler range and off the Zc grid, on every RV, with E of one symbol, below Zc, equal to the non-filler count and past two wraps, and Qm taken in turn. The selected bits, the channel bank with filler at +127 and the HARQ store of a first transmission are compared. Nine encode and decode jobs of one to eight blocks, with C not dividing B', unequal E_r, up to four layers and limited buffers, are compared block by block.
   * - ``code_rom_check``
     - code table
     - A fresh run of the generator must give the committed ``uln_code_rom_pkg`` and schedule.

Coverage of findings
--------------------

The design review chapter names the test or run that covers each review
finding. The requirement's corner case of an abort while HARQ write-back is
in flight is ``tb_harq_abort``. A redundancy version starting mid-buffer is
tested without a soft buffer in ``tb_corner_rv_mid`` and on an empty soft
buffer in ``tb_harq_rv_mid``. In the companded formats the requirement's
corner cases are repeated by ``tb_compand_midbuffer``, ``tb_compand_filler``,
``tb_compand_saturated`` and ``tb_compand_abort``.

Coverage
--------

``make coverage`` measures line, branch and cover point coverage of the RTL
with Verilator's own instrumentation. It runs the top-level tests again on
builds made with ``COVERAGE=1``, which adds ``--coverage-line`` and
``--coverage-user`` to the testbench build and gives every run its own data
file. These builds and runs are placed in ``$(BUILD)/coverage``. When
``make test`` runs in the same command, as in CI, the top-level tests run
only on these builds and ``make test`` takes their verdicts from there. Every 32-lane test of both configurations is
run (``COV_SMALL_TESTS``), and the 384-lane tests named in
``COV_LARGE_TESTS`` on the shipped default build. The 384-lane tests left
out are named in the summary.

The data files of the tests that pass are merged with ``verilator_coverage
--write``. A test on the known failing list that fails is not merged. Each
figure is counted by ``verilator_coverage --report summary`` on the merged
points of one unit (one folder of ``rtl/``). Verilator counts blocks, not
source lines:

- line points are statement blocks, ``case`` items and the arms of an
  ``if`` and ``else if`` chain,
- branch points are the two arms of a plain ``if`` (with or without
  ``else``) and of a conditional operator,
- a module built with more than one parameter set, or in both the default
  and the bare build, has its own points for each set.

The report folds the points of one source position (file, line, column,
kind and arm) into one, which counts as covered when any build, parameter
set or instance reached it. The bare build, the two data masters and the
32-lane and 384-lane builds each elaborate their own copy of the same
source, and the bare build's tests only post jobs that complete
unsupported, so without the fold its idle copies would count against
source that the default build runs.

The target is 90 percent of lines and 90 percent of branches in each of
the units ``fe``, ``dma``, ``seg``, ``rr``, ``harq``, ``core`` and ``enc``
(``COV_UNITS``) and in the RTL as a whole. The remaining folders (``top``
and ``lib``) are printed but not checked alone. Every
cover point must be hit, except those named with their reason in
``dv/coverage/known_missed.txt``, which the report prints as known issues. A cover property or covergroup bin is counted once
per instance and is hit when any build reached it, because a build that
leaves a unit out keeps the checker of its idle port.

.. list-table::
   :header-rows: 1

   * - Left out of the RTL figure
     - Reason
   * - ``dv/tb``
     - testbench code, not part of the design
   * - ``verilated_std.sv``
     - Verilator's own ``std`` package (process, semaphore, mailbox), which
       the testbench classes pull in
   * - ``formal``
     - formal checkers that the simulation binds as well, never
       synthesized
   * - ``rtl/chk``
     - bound checkers, simulation only and never synthesized. Their cover
       properties are still counted as cover points.
   * - ``rtl/core/uln_code_rom_pkg.sv``
     - generated constant table, compared with a fresh generation by
       ``code_rom_check``
   * - mask and power functions of ``uln_crc`` and ``uln_core_crc``, and
       ``first_level`` of ``uln_qc_shifter`` (by line range)
     - called only to compute localparams, which Verilator evaluates during
       elaboration, so their blocks never count at run time
   * - the arms of ``k0_numerator`` in ``uln_seg_calc``, ``poly_of`` in
       ``uln_core_crc`` and ``segment_end`` in ``uln_rr_ctrl`` (arm points
       only)
     - each arm is a bare ``return``, and Verilator 5.052 places the arm's
       counter after the return, so the arm reads zero however often it
       runs. The ``else`` arms and the conditional operators inside the
       arms are still counted, and the ``k0_numerator`` arms are counted by
       the ``c_k0_*`` cover points instead

Verilator gives the functions of a package (``uln_pkg``, such as the
saturating adders) no points, so they are not measured at all.

A job at 32 lanes has one block, because a second code block needs a
lifting size above 32. The points below are therefore reached only by
384-lane tests (or, for the unsupported rule, by the bare build), each by
the tests named here from their stimulus.

.. list-table::
   :header-rows: 1

   * - Point
     - Tests
   * - ``c_multi_block``
     - ``tb_multiblock``, ``tb_cores_order``
   * - ``c_encode_multi_block``, ``c_block_crc``
     - ``tb_encode_large``
   * - ``c_later_block``
     - ``tb_harq_multiblock``
   * - ``c_cores_out_of_order``
     - ``tb_cores_order``
   * - ``c_kill_token``
     - ``tb_kill_multiblock``
   * - ``c_kill_emit``
     - ``tb_kill_multiblock`` and ``tb_cores_kill``, whose kills meet a
       multi-block job with blocks still to be handed out
   * - ``c_kill_start``
     - ``tb_cores_kill``, whose first abort meets a job whose blocks hold
       all four banks while both cores decode other blocks
   * - ``c_rule_unsupported``
     - ``tb_encode_none``, ``tb_harq_none`` (bare build)

The exclusions are read from ``dv/coverage/exclude.txt``, where each pattern
carries its reason. A pattern may be limited to a line range and to
Verilator point kinds (``@case``, ``@if``). A point in a file that is
neither under ``rtl/`` nor excluded stops the target, and so does a line
range that no longer holds a point after an edit of its file.

The target prints a table of units with a verdict for each, the cover
points with their counts, and a verdict line, and writes them to
``$(BUILD)/coverage/summary.txt``. Every uncovered point is listed in
``missed_blocks.txt`` with its source line, and annotated sources are
written to ``annotated/`` in the same folder. The target fails when a
checked unit or the total is below 90 percent in lines or branches, when a
cover point is missed, and when a figure cannot be produced: a test that
fails and is not a known failure, a passing test without a data file, a
unit without points, or a line of the data or of the report that cannot be
read.

Cover points
------------

Cover points are ``cover property`` statements in bound modules of their
own (``rtl/chk/uln_*_cover.sv``, bound by ``rtl/chk/uln_cover_bind.sv``)
and in the testbench (``dv/tb/uln_tb_cover.sv`` on both masters,
``uln_tb_axil_chk`` and ``uln_tb_axi_chk``). Points in a generate loop are
written out one by one, because Verilator merges the points of a generate
loop into one (its hierarchy reads ``g_rv[*]``), which would count every
RV as hit once any RV is. The per-ID error points of ``uln_tb_cover`` are
written out for IDs 0 to 7 under one ``if`` each, and the module stops
elaboration when a master uses a higher ID.

.. list-table::
   :header-rows: 1

   * - Module, bound in
     - Points
     - Event
   * - ``uln_fe_cover``, ``uln_job_fe``
     - ``c_decode_rv0`` to ``c_decode_rv3``, ``c_encode_rv0`` to
       ``c_encode_rv3``, ``c_decode_qm1`` to ``c_decode_qm8``,
       ``c_encode_qm1`` to ``c_encode_qm8``
     - a decode and an encode job dispatched with each RV and each Qm (1, 2,
       4, 6, 8)
   * -
     - ``c_decode_lbrm``, ``c_encode_lbrm``, ``c_decode_retry``,
       ``c_decode_csi``, ``c_encode_g_odd``, ``c_encode_out_unaligned``
     - limited buffer, retry and CSI jobs, encodes with G not a multiple of
       8 and an output buffer off a 64-byte boundary
   * -
     - ``c_harq_first_rv_mid``, ``c_harq_combine``
     - a HARQ first transmission with RV 1 to 3 (mid-buffer start on an
       empty soft buffer), a combining job
   * -
     - ``c_ring_mixed_ops``, ``c_ring_wrap``
     - an encode after a decode in one ring or the other way round, a
       consumer index wrapping to 0
   * -
     - ``c_kill_before_dispatch``, ``c_kill_harq_job``
     - a kill of a fetched job before dispatch, of a dispatched HARQ job
   * -
     - ``c_harq_held_other_passes``, ``c_harq_invalid_full``
     - a dispatch while a HARQ job waits for its process, the
       invalid-process table full with a completion held
   * -
     - ``c_arb_weight_zero``, ``c_arb_strict_over_weighted``
     - a grant to a weighted queue of weight 0 against other weighted
       requests, a strict grant with weighted requests waiting
   * -
     - ``c_quiesce_busy``, ``c_write_without_byte0``
     - QUIESCE with busy slots, a register write with the byte 0 strobe low
   * - ``uln_fe_cover_lock``, ``uln_harq_lock``
     - ``c_harq_first_kept``
     - a first transmission completing OK or TB CRC failed whose process
       stays in the table, because a job of the process copied after it has
       completed aborted or bus error
   * - ``uln_fe_cover_abort``, ``uln_job_table``
     - ``c_abort_killed``, ``c_abort_pending``, ``c_abort_pending_again``,
       ``c_abort_refused_committed``, ``c_abort_refused_unposted``,
       ``c_abort_refused_table_full``
     - each abort outcome, an abort refused with all four pending entries
       in use
   * -
     - ``c_abort_over_bus_kill``
     - a bus kill that landed while an abort of its slot was being decided,
       overruled by that abort
   * - ``uln_fe_cover_cpl``, ``uln_completion``
     - ``c_cpl_ring_full``
     - a full completion ring
   * - ``uln_fe_cover_irq``, ``uln_irq_coalesce``
     - ``c_irq_count``, ``c_irq_count_before_timer``, ``c_irq_timer``
     - interrupt by count alone, by count with a timer set, by timer alone
   * - ``uln_seg_cover``, ``uln_seg_calc``
     - ``c_set0_bg1`` to ``c_set7_bg2``
     - a decode block of each lifting-size set on each base graph
   * -
     - ``c_zc_min``, ``c_filler_four_columns``, ``c_repetition``,
       ``c_multi_block``, ``c_encode_multi_block``
     - Zc 2, four or more columns of filler, E above the non-filler part of
       the circular buffer, a second block of a decode and of an encode
   * -
     - ``c_k0_rv0_bg1`` to ``c_k0_rv3_bg2``
     - the k0 numerator of each RV on each base graph
   * -
     - ``c_rule_opcode``, ``c_rule_unsupported``, ``c_rule_tbs``,
       ``c_rule_fields``, ``c_rule_zc_lanes``, ``c_rule_ncb_filler``,
       ``c_rule_harq_stride``, ``c_rule_g_multiple``, ``c_rule_e_symbols``,
       ``c_rule_e_range``
     - each descriptor check failing, in check order: opcode, unsupported
       feature, TBS, fields, Zc above ``LANES``, Ncb inside the filler,
       HARQ stride, G not a multiple of Qm times layers, E range per block,
       E range of the larger blocks
   * -
     - ``c_rule_harq_stride_6bit``, ``c_rule_harq_stride_4bit``,
       ``c_harq_format_change``, ``c_harq_block_6bit``, ``c_harq_block_4bit``
     - the HARQ stride check failing in format 1 and in format 2, the
       HARQ_FORMAT value seen by the segmentation unit changing, blocks
       handed out in format 1 and in format 2
   * -
     - ``c_kill_calc``, ``c_kill_emit``
     - a kill during the calculation and while blocks are handed out
   * - ``uln_seq_cover``, ``uln_dec_seq``
     - ``c_cores_out_of_order``, ``c_cores_both_decoding``
     - a later block of the job at the head of the order queue finished on
       the other core first, both cores decoding
   * -
     - ``c_kill_token``, ``c_kill_loaded``, ``c_kill_concat``
     - a kill of a block token, of a loaded bank before its start, of a
       result on its way to the concatenator
   * - ``uln_rr_cover``, ``uln_top``
     - ``c_llr_beat_saturated``, ``c_kill_fill``
     - an LLR beat of 64 saturated values (127, -127 or -128), a kill while
       the input path fills a bank
   * - ``uln_harq_cover``, ``uln_harq_pass``
     - ``c_first_transmission``, ``c_combining``, ``c_later_block``,
       ``c_combine_saturated``
     - passes of first transmissions and of combinations, a pass of block 1
       or later, a combined value saturated
   * -
     - ``c_kill_pass``, ``c_kill_writeback``
     - a kill during a pass, a kill with write-back entries in flight
   * -
     - ``g_format[f].c_format_first``, ``g_format[f].c_format_combined``
     - a pass of a first transmission and of a combination in format f,
       for f = 0, 1 and 2
   * -
     - ``c_unused_code_read``
     - an expanded lane holding the unused pattern in format 1 or 2
   * - ``uln_core_cover``, ``uln_dec_core``
     - ``c_stop_first_sweep``, ``c_stop_later_sweep``, ``c_retry``
     - early termination in the first sweep and later, a retry attempt
   * -
     - ``c_kill_start``, ``c_kill_decode``, ``c_kill_unload``
     - a kill at the start, during the decode and around the unload
   * -
     - ``c_reset_chan_read``
     - a reset of one cycle with a decoder read of the channel bank taken
       in the cycle before it
   * - ``uln_enc_cover``, ``uln_tb_segment``
     - ``c_tb_crc_spill``, ``c_block_crc``, ``c_kill_payload_read``
     - a TB CRC that does not fit the last payload beat, a CB CRC attached,
       a kill while the payload is read
   * - ``uln_enc_out_cover``, ``uln_enc_path``
     - ``c_kill_coded_write``
     - a kill of the job whose coded-write request waits for the data
       mover, or whose group is between that request and its last data
       beat (``coded_wr``)
   * - ``uln_job_cover``, ``uln_top``
     - ``c_harq_fail_then_pass``
     - a HARQ decode on a process completing with status OK after the last
       first transmission on that process completed with a TB CRC failure
   * -
     - ``c_abort_before_harq_write``
     - an abort of a dispatched HARQ decode before its first HARQ write
       request
   * - ``uln_tb_cover``, data and HARQ masters
     - ``g_order.c_r_interleaved``, ``g_order.c_r_out_of_order`` (data
       master)
     - read beats of two bursts interleaved, a read burst finishing ahead
       of an older one of another ID
   * -
     - ``g_read0.c_error`` to ``g_read3.c_error`` and ``g_write4.c_error``
       to ``g_write7.c_error`` (data), ``g_read0.c_error`` and
       ``g_write1.c_error`` (HARQ)
     - an error response on each read and write ID of the master
   * -
     - ``c_reset_in_write``, ``g_coded.c_reset_in_coded_write``
     - reset between the first and last beat of a write burst, of a coded
       write (ID 5)
   * -
     - ``g_coded.c_coded_end_partial``
     - the last beat of a coded write with its top byte strobe low (an
       output that ends inside a 64-byte word)
   * -
     - ``g_records.c_first_record_after_busy_reset`` (data)
     - the write response of the first completion record after a reset
       that found a burst open on the data master
   * - ``uln_tb_axil_chk``, ``uln_tb_axi_chk``
     - unnamed
     - a write and a read of one register together, W data ahead of its
       address, and 8 reads and 4 writes open

Six items of the tests above are not plain events of one unit. Four have a
point, and two are checked by their tests alone, because no port or bound
checker can see them.

.. list-table::
   :header-rows: 1

   * - Item
     - Point or check
   * - the first completion after reset
     - ``g_records.c_first_record_after_busy_reset``. The first completion
       after the power-on reset, with no burst open, is reached by every
       test and checked by ``tb_decode_one``.
   * - a first transmission that fails followed by a combination that
       passes
     - ``c_harq_fail_then_pass``
   * - an abort before the first HARQ write
     - ``c_abort_before_harq_write``
   * - the unaligned end of an encode's output buffer
     - ``g_coded.c_coded_end_partial``
   * - the random initial state
     - ``tb_rand_init`` is the check. The state before the first reset is
       set by a simulator option (``+verilator+rand+reset+2``), every test
       starts with a reset, and no port or bound checker can tell a random
       start from a zero one. The test fails unless the reset values and
       two jobs come out right from that state.
   * - the decode of encoder output
     - ``tb_encode_loop`` is the check. The testbench turns the coded bytes
       it reads back into LLRs in a buffer of the decode job's own, so the
       link between the two jobs exists only in the testbench. The test
       compares every decode with the encoded payload.
