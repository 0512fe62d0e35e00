=========
Test plan
=========

The TMU is checked at two levels. Unit benches under ``dv/unit`` drive the
hardest units on their own (addressing, LOD, filter, texel cache, miss table,
micro-TLB, descriptor cache, control). The top-level testbench under ``dv/tb``
drives the whole block through its five ports and checks every result beat
against the transaction-level model in ``dv/tb/model``, which is written from
the interface specification. Tests are named as ``dv/run.py`` prints them,
and the index at the end gives every test case with what it covers.

Top-level environment
=====================

The environment is built from pyuvm classes. Every cocotb test calls
``start_env`` (or ``TmuEnv(dut, ...)``), which clears the pyuvm singletons,
builds a fresh ``TmuTest`` under ``uvm_root``, runs the build, connect and
start-of-simulation phases and starts the run phase in the background. The
cocotb test then plays the part of the run phase body. Several tests in one
module therefore each get their own hierarchy.

.. list-table:: Components
   :header-rows: 1
   :widths: 28 72

   * - Component
     - Job
   * - ``TmuTest``
     - base test, holds the environment
   * - ``TmuEnv``
     - the environment, with the register helpers, the reference model and
       the traffic methods (``send_warp``, ``send_quads``, ``wait_done``,
       ``check``, ``compare_records``)
   * - ``ShaderAgent``
     - sequencer, driver and monitor of the request and result ports. The
       driver takes warp items from the sequencer and sends their beats as
       request credits allow. The monitor publishes every result beat and
       returns result credits at the configured rate.
   * - ``L2Responder``
     - AXI read slave with latency, reordering, interleaving and injected
       SLVERR or DECERR ranges, over a cocotbext-axi memory. It can hold
       back every line fill until a given number are outstanding.
   * - ``MmuResponder``
     - walk responder with 4 KiB and 64 KiB pages and fault codes
   * - ``ApbAgent``
     - cocotbext-apb master for the registers and a monitor of every APB
       transfer
   * - ``ScoreboardComponent``
     - predicts each result from the model when it arrives and compares
       status and data, then publishes the checked beat. When the status
       differs from the model's, it asks the test's alternate predictors, if
       any, before it reports a mismatch.
   * - ``CoverageCollector``
     - counts the cover points below from the analysis ports

Traffic is sent as sequences on the shader sequencer. ``WarpSequence`` sends
given warps (``send_warp``), and ``QuadSequence`` packs a list of quads into
warps of eight beats (``send_quads`` and ``run_quads``).

Results of one warp id are expected in the order their beats were sent, so the
scoreboard keeps one queue per warp id and compares every beat's number, lane
mask, status and all 256 data bits. An extra or duplicated beat finds the wrong
beat (or none) at the head of its queue, and a missing beat is left in its
queue when ``check`` runs. ``check`` also fails on an expected result set with
``expect`` or a cancel set with ``cancel`` that no result used, on a result sent
without a result credit and on a request credit that comes back before its
warp's beat 7. When every sent beat has its result, ``check`` further requires
all 32 request credits back at the shader and no line fill, refetch or walk
outstanding, because every quad waits for its lines. A descriptor or sampler
prefetch can outlast the last result, so ``finish`` waits for every burst to
end and then reads STATUS, which must show IDLE alone.

Cover points
============

Every point is sampled from what the ports show, except where the table says
otherwise. A test brings about a condition, and the collector counts it when
the port transactions show it happened. Each simulation writes the counts of
its tests to ``cover_points.json``, and ``make coverage`` adds them up over
the suite.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 24 40 36

   * - Group
     - Point
     - Sampled from
   * - ``sample``
     - format (13) by filter mode (nearest, linear, trilinear) by address
       mode of U (4) by view (2D, 2D array), and format by filter mode on a
       cube, where address modes do not apply, 351 bins
     - checked results with status OK and a lane set, with the descriptor and
       sampler the model read for them
   * - ``bc7``
     - every mode (its subset count in the name), the reserved mode, every
       partition shape of the 2-subset and of the 3-subset table (64 each),
       every rotation of modes 4 and 5 and both index selections of mode 4
     - the header fields of every BC7 block that the model read for a checked
       OK result
   * - ``bc6h``
     - every mode 1 to 14 and the reserved modes, each for BC6H_UF16 and
       BC6H_SF16, and a texel of -Inf from a block that is -Inf in that channel
       over every texel (equal endpoints of -32768) or over part of it
       (endpoints of -32768 and -32767, weights below 32)
     - the mode field of every BC6H block that the model read for a checked
       OK result, and the model's decoded value of every texel read
   * - ``aniso``
     - probe count N from 1 to 16
     - checked OK results of ops other than SAMPLE_LOD, per enabled lane
   * - ``status``
     - every status code from OK to DATA_ERROR
     - result port
   * - ``park``
     - a warp parked, a REPLAY and a CANCEL, each also while another warp has
       beats in flight
     - APB reads of FAULTQ_HEAD0 and PARK_INFO, writes of PARK_CMD, and the
       scoreboard's beats without a result
   * - ``invalidate``
     - texel cache, descriptor cache and TLB invalidates
     - APB writes of INVALIDATE
   * - ``inject``
     - every injected error kind: SLVERR and DECERR on a line fill, a bus
       error on a table fetch, both walk fault codes, and the RAM and flop
       errors of the injection helpers
     - R channel responses and walk responses. The RAM and flop errors are
       reported by the injection helpers through ``coverage.inject_hook``.
   * - ``counter``
     - every error counter seen nonzero
     - APB reads of ERR_COUNT
   * - ``resource``
     - a fully locked set, a full footprint FIFO, 128 line fills outstanding
     - the first two are internal and are reported by the test that brings
       them about through ``coverage.event_hook``. The fills are counted from
       AR and R.
   * - ``credits``
     - request credits exhausted with a warp waiting, result credits
       exhausted with beats in flight
     - shader driver and result credit count at the ports
   * - ``reset``
     - reset with beats or bursts in flight
     - the environment's reset and the L2 responder

A point that no port can show is never counted from inside the design by the
collector. A missed point is listed in the report as missed.

For the full footprint FIFO, ``test_cover`` holds a quad at the FIFO head
behind a slow walk and sends anisotropic quads whose passes each hit one
resident line, so PERF_HITS counts the entries written behind the head. The
point is reported when PERF_HITS stops between 511 and 513 while more passes
wait.

The APB monitor takes an access at the falling edge of its last cycle, where
the master samples PREADY and PRDATA too. The slave changes its outputs only
after a rising edge, so these are the values the next rising edge completes.
The access is published before the master returns its data, so a read made as
the last act of a test is counted.

.. list-table:: Top-level test modules and the points they aim at
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Aims at
   * - ``test_smoke``, ``test_nearest``, ``test_cube``, ``test_random``,
       ``test_review``
     - ``sample``, ``aniso`` and ``status/ok``
   * - ``test_errors``
     - ``status``, ``inject`` (bus errors and walk faults), ``counter``,
       ``park``
   * - ``test_park``, ``test_ordering``
     - ``park``, ``invalidate``, ``resource/fills_128``, ``reset``
   * - ``test_ecc``, ``test_ecc_rate``, ``test_parity``, ``test_model_cases``,
       ``test_dsc_meta``
     - ``inject`` (RAM and flop errors), ``counter``, ``resource``
   * - ``test_memory``, ``test_perf``
     - ``invalidate``, ``credits``
   * - ``test_counter_limits``, ``test_refetch``, ``test_head_check``
     - ``counter``, ``inject`` (data-store, state and tag errors)
   * - ``test_reset``, ``test_reset_points``
     - ``reset``, ``credits``
   * - ``test_update_window``
     - ``invalidate``, ``reset``, ``inject`` (bus errors and walk faults),
       ``resource/locked_set``
   * - ``test_clear_point``
     - ``invalidate``, ``inject`` (data-store and state errors),
       ``resource/locked_set``, ``resource/fills_128``
   * - ``test_refetch_timing``, ``test_refetch_xlate``, ``test_refetch_beats``
     - ``inject`` (data-store, state and miss entry errors, walk faults),
       ``counter``, ``resource/fills_128``
   * - ``test_cover``
     - every ``sample`` bin in one sweep, ``inject/xlate_permission``,
       ``inject/tlb_parity``, ``counter/tlb_parity``, ``counter/req_dbe``,
       ``resource/footprint_fifo_full``
   * - ``test_soak``
     - every group at once, for the interactions between them
   * - ``test_fault_corners``, ``test_fault_bursts``
     - ``park``, ``status``, ``inject`` (bus errors, walk faults and
       data-store errors), ``counter``, ``reset``
   * - ``test_prefetch``
     - ``inject`` (bus errors on table fetches), ``park``
   * - ``test_first_use``
     - ``reset``, ``park``, ``invalidate``, ``resource/fills_128``,
       ``inject`` (bus errors on fills and table fetches, walk faults,
       data-store and state errors)
   * - ``test_bptc``
     - ``bc7`` and ``bc6h`` (every point), ``sample`` for the BC6H and BC7
       formats
   * - ``test_counters``, ``test_design_cases``, ``test_spec_registers``,
       ``test_spec_sampling``, ``test_idle_inputs``
     - no group of their own. They check rules of the interface
       specification, and their counts add to the groups their traffic
       reaches.

Soak runs
=========

``test_soak`` runs long random traffic in which every feature meets the others.
Each run places 14 textures of every format and view, on 4 KiB and 64 KiB
pages, three textures whose pages fault until software maps them, a texture
with lines that end in SLVERR or DECERR, invalid descriptors, descriptors and
samplers whose fetch fails, and samplers with every anisotropy limit. Quads
take any op, a random place, scale and stretch, and sometimes a reserved op or
an index beyond the table. While the traffic runs, other coroutines act as
software and as the fault source:

* a service loop pops fault records at its own pace, so the queue fills, and
  replays (after mapping the faulted page) or cancels every parked warp,
* an injector flips one or two bits of the data-store word that holds a texel
  a recent quad read, and sends that quad again, or flips the tag or state
  parity of a random tag line,
* an invalidator writes random INVALIDATE bits and waits for them,
* the result credit rate and the memory and walk latencies change from phase to
  phase.

Every phase has both state flips and texel cache invalidates, and the first
invalidate of a phase, written 300 to 1,500 cycles after its start, always
clears the texel cache. Up to 40 cycles after each texel cache invalidate
write, the invalidator also flips the state parity of one to three lines that
some sub-pass holds, so a bad state on a PENDING line meets a clear point.

A quad whose walk faulted before software mapped the page can still return
XLATE_FAULT without a park. For that case the test gives the scoreboard an
alternate prediction made with every page mapped after the beat's acceptance
unmapped.

Each phase ends with every beat answered. The test then reads every record and
matches it against the records the model made for results, one per failing
line fill and one per park it saw, in order within each unit. It compares the
error counters that the run decides exactly (BUS_ERROR, XLATE_FAULT,
DESC_ERROR, FAULTQ_OVERFLOW, and zero for errors it did not inject),
PERF_QUADS and PERF_RBEATS. REFETCH must lie between the number of refetch
ARs (ARID 0x80) and DATA_DBE plus STATE_PARITY, because only those two errors
start a refetch and a refetch is counted before its AR goes out. STATE_PARITY
must not exceed the number of state flips, because a bad state is found at
most once before its refetch, the end of its fill or a clear rewrites it.
A later beat of a parked warp can make its descriptor cache record before the
park and again when it is issued after a REPLAY, so such records are accepted
on top of the expected ones. Record and counter mismatches are collected and
reported together at the end, so one of them does not stop the run, while a
result mismatch fails at once.
``top:test_soak:test_soak_reset`` resets the block with fills, walks, parked
warps and records outstanding, and then runs more checked traffic. Seeds come
from the run's seed, and every test prints one ``METRIC`` line with its warps,
results and fault records.

Line and branch coverage
========================

``make coverage`` runs the whole suite once with ``dv/run.py --coverage``.
That builds every bench with Verilator's ``--coverage-line``, so each
simulation writes its own ``coverage.dat``. The files are merged with
``verilator_coverage``, and ``dv/coverage/report.py`` reads the merged data
and prints the line and branch figures per file and in total, with the cover
points. The targets are 90% of lines and 90% of branches of the RTL.

Verilator marks blocks and case items as line points and the arms of ``if``
and ``?:`` as branch points, and gives each point the source lines it stands
for. We count a source line as covered when every point that stands for it
was reached, and we count each ``if`` arm, ``?:`` arm and case item as one
branch. An ``if`` without an ``else`` still has an else arm, which counts as a
branch but stands for no line. Points of every instance and every run of a
file are added up. Figures are truncated, never rounded up. The target fails
when a figure is below 90%, when a cover point of this plan has a count of 0,
when a design file has no line point and no exclusion, when the data is
missing, or when a line of it does not parse. A design file without a line
point also counts in the line figure, with every line that holds code counted
as not hit, so it cannot drop out of the figure. Every cover point is written
to ``cover_points.json`` by every top-level simulation, with 0 when it was not
hit, so a point that no test samples is still seen.

Files left out of the figures are listed in ``dv/coverage/exclusions.txt``,
each with its reason. The assertion checkers are left out because they are
not part of the design. The interfaces and the packages of parameters, types
and constant tables hold no statement. The top level, the data store and the
data unit hold only instances, port connections and continuous assignments,
which Verilator gives no line point. The two assignments of the data unit with
logic in them are therefore not measured by line coverage.

Fault corners
=============

Most error tests take one fault at a time. The modules ``test_fault_corners``
and ``test_fault_bursts`` put faults together, or against a full resource, and
check every result against the model, every fault record against the rules
under Fault queue in the interface specification and every error counter
against what the ports showed. Records of different units may interleave, so
the records of each unit are compared on their own. Descriptor cache records
are compared in order, and fill records are compared in order by one test of
their own. BUS_ERROR must equal the failing bursts seen on the R channel,
XLATE_FAULT the faulting walk responses and DESC_ERROR the DESC_ERROR results.
The seed of the run moves the textures within their pages and changes the
memory and walk timing.

.. list-table:: Fault corners and their tests
   :header-rows: 1
   :widths: 48 52

   * - Corner
     - Test
   * - a parking translation fault, a failing line fill and an index error
       against a full queue, then one pop, one kept record and one more drop,
       the drain, CLEAR_OVERFLOW and the replay of the warp parked meanwhile
     - ``top:test_fault_corners:test_queue_full_faults_keep_coming``
   * - all 16 park slots taken and a 17th fault, then CANCEL, CANCEL followed
       by REPLAY, codes 0 and 3, a command to an empty slot, REPLAY into the
       same fault (the warp parks again), REPLAY followed by CANCEL and REPLAY
       of the rest in reverse slot order
     - ``top:test_fault_corners:test_park_slots_full_commands_every_order``
   * - CANCEL written as soon as a park shows, with the later beats still in
       flight, and REPLAY written at once into a fault still present
     - ``top:test_fault_corners:test_cancel_and_replay_race_results``
   * - an index error, a reserved op, a quad with a bus error and a
       double-bit error on two of its lines, and a quad with a translation
       fault and a bus error on two of its lines, in one warp
     - ``top:test_fault_corners:test_mixed_faults_one_warp``
   * - a failing fill on one line of a quad and a double-bit error that
       outlives both refetches on another (the quad must return BUS_ERROR)
     - ``top:test_fault_corners:test_bus_and_data_error_one_quad``
   * - descriptor and sampler faults on one beat in every pair, then a
       descriptor fixed and the descriptor cache invalidated while a warp is
       parked on it
     - ``top:test_fault_corners:test_table_faults_and_fixed_descriptor``
   * - a texel cache invalidate while fills that end in SLVERR and DECERR are
       PENDING
     - ``top:test_fault_bursts:test_invalidate_with_failing_fills_pending``
   * - a texel cache invalidate while the refetch after a double-bit error is
       in flight, once ending OKAY and once in SLVERR
     - ``top:test_fault_bursts:test_invalidate_during_refetch``
   * - counters and the interrupt under a burst of mixed faults, with a
       counter cleared during the burst
     - ``top:test_fault_bursts:test_counters_and_irq_under_bursts``
   * - reset with a full, overflowed queue, four parked warps and a failing
       fill outstanding, then clean traffic and a new park
     - ``top:test_fault_bursts:test_reset_with_records_and_parks``
   * - eight failing fills whose last beats interleave on the R channel, so
       their records must enter the queue in the order those beats arrived
     - ``top:test_fault_bursts:test_fill_records_in_arrival_order``

Limits and refetch causes
=========================

A capacity is checked at its figure, not only below it. The L2 model holds
every line fill, or the MMU model every walk, until the specification's number
is outstanding, and the test fails when the hold ends without reaching it or
when one more goes out. Counters are taken to their limits by writing the
counter flops: the performance counters at any time, the error counters in the
cycle that leaves reset, because their bound checker flags any other jump.
Every refetch cause of the data store errors section of the interface
specification has a directed test that checks the refetch AR, every error
counter and every result.

.. list-table:: Limits, refetch causes and their tests
   :header-rows: 1
   :widths: 62 38

   * - Case
     - Test
   * - exactly 128 line fills outstanding, one per ARID 0x00 to 0x7F, with
       192 asked for, then PERF_MISSES and PERF_RBEATS against the lines and
       the R channel
     - ``top:test_ordering:test_fills_outstanding``
   * - a one-cycle reset with 128 line fills and a refetch outstanding, then
       the same lines and new ones from the reset state, with no burst from
       before the reset answered after it
     - ``top:test_ordering:test_reset_many_fills``
   * - exactly eight walks outstanding, one per walk id
     - ``top:test_memory:test_walks_outstanding``
   * - DESC_ERROR stopped at 0xFFFF_FFFF still sets COUNTER_CHANGED and irq
       when enabled, and nothing when not, and counts again after a clear
     - ``top:test_counter_limits:test_error_counter_saturates``
   * - DATA_SBE one below the limit takes two events in one cycle and stops
     - ``top:test_counter_limits:test_error_counter_saturates_in_one_step``
   * - every performance counter wraps, PERF_HITS and PERF_MISSES by four in
       one cycle
     - ``top:test_counter_limits:test_perf_counters_wrap``
   * - double-bit error in a READY line
     - ``top:test_refetch:test_refetch_double_bit``
   * - double-bit error in a READY line whose recorded PA has bad parity
       (the refetch is translated again)
     - ``top:test_refetch:test_refetch_double_bit_bad_recorded_pa``
   * - bad state parity on a READY line
     - ``top:test_refetch:test_refetch_state_parity``
   * - bad state parity on an ERROR line after SLVERR, memory repaired
     - ``top:test_refetch:test_refetch_bus_error_line_state_parity``
   * - bad state parity on a line whose walk faulted, page mapped since
     - ``top:test_refetch:test_refetch_faulted_line_state_parity``
   * - bad tag parity on an ERROR line at the FIFO head (no refetch)
     - ``top:test_refetch:test_no_refetch_bus_error_line_tag_parity``
   * - bad tag parity on a READY line at the FIFO head (no refetch), then the
       lookup that finds it
     - ``top:test_refetch:test_no_refetch_ready_line_tag_parity``
   * - double-bit error in a READY line whose tag parity goes bad after its
       lookup, with a valid recorded PA, so the head check counts no
       TAG_PARITY
     - ``top:test_head_check:test_double_bit_error_bad_tag``
   * - bad state parity and bad tag parity on a READY line with a valid
       recorded PA, again without TAG_PARITY
     - ``top:test_head_check:test_state_parity_bad_tag``
   * - SLVERR fill whose line gets a flipped tag bit after it closed, before
       the head check: the LINE_BUS record names the line VA, every park
       register reads zero and every counter is exact
     - ``top:test_head_check:test_bus_error_tag_bad_after_close``
   * - the same with DECERR and the tag bit flipped while the fill is in
       flight
     - ``top:test_head_check:test_bus_error_tag_bad_during_fill``
   * - a one-cycle reset, the minimum, with fills and walks outstanding, an
       APB read in the first cycle after it and a warp sent on the first
       request credit, then every result against the model
     - ``top:test_reset:test_minimum_reset_mid_traffic``
   * - a one-cycle reset at the edge after the one that takes the first or
       the second R beat of a line fill (its place counted per ARID from the
       AR at the ports), then the same lines and new ones from the reset state
     - ``top:test_reset:test_reset_after_fill_beat/beat=first``,
       ``top:test_reset:test_reset_after_fill_beat/beat=second``

Line state updates at the end of a fill
=======================================

When the last beat of a line fill arrives, or the fill's walk faults, the miss
table sends the tag stage the line's new state (READY, or ERROR). Such an update
must never land on a line that a clear point or a reset has dealt with in the
meantime. ``test_update_window`` holds the fill's burst in the L2 model (or its
walk in the MMU model) and releases it so that the last beat is taken at a
chosen rising edge. The event under test is then placed at every offset from
four cycles before to four cycles after that edge. Each test runs once for
every kind of fill: OKAY, SLVERR, DECERR and a translation fault. Only the first
fill of the line fails, because the L2 model chooses the response when it takes
the AR and the error range is removed right after, and the page is mapped right
after the faulting walk response. A quad that reads the line after the clear
must therefore see a good line, and one that still sees the old error is caught
by the scoreboard.

In the split tests an earlier quad allocates the line rather than the split
quad itself. If the split quad allocated it and its locked sub-pass were
looked up first, the fill would start only after the clear point, and the
window could not be placed.

.. list-table:: Update window tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Event and traffic
   * - ``top:test_update_window:test_invalidate_stalled_quad/kind=okay``,
       ``top:test_update_window:test_invalidate_stalled_quad/kind=slverr``,
       ``top:test_update_window:test_invalidate_stalled_quad/kind=decerr``,
       ``top:test_update_window:test_invalidate_stalled_quad/kind=xlate``
     - INVALIDATE.TEXEL_CACHE written at the offset. The quad that allocated
       the line also reads a new line of a set whose 16 resident ways have
       uncorrectable counts, so it waits at the tag stage with its allocation
       made, and the clear point follows the state update by a few cycles.
       The two lines use different data banks, so the pass is one sub-pass.
   * - ``top:test_update_window:test_invalidate_hits_on_set/kind=okay``,
       ``top:test_update_window:test_invalidate_hits_on_set/kind=slverr``,
       ``top:test_update_window:test_invalidate_hits_on_set/kind=decerr``,
       ``top:test_update_window:test_invalidate_hits_on_set/kind=xlate``
     - The same write, while the quad that allocated the line waits in the
       footprint FIFO and three warps hit six resident lines of the line's
       set and allocate four new ones around the last beat.
   * - ``top:test_update_window:test_own_clear_near_last_beat/kind=okay``,
       ``top:test_update_window:test_own_clear_near_last_beat/kind=slverr``,
       ``top:test_update_window:test_own_clear_near_last_beat/kind=decerr``,
       ``top:test_update_window:test_own_clear_near_last_beat/kind=xlate``
     - The tag stage's own clear point, with the quad of the first test
       waiting. The offset runs from the cycle in which the tag stage's lock
       wait count (read through its hierarchy name) reaches 1,024 to the last
       beat.
   * - ``top:test_update_window:test_reset_near_last_beat/kind=okay``,
       ``top:test_update_window:test_reset_near_last_beat/kind=slverr``,
       ``top:test_update_window:test_reset_near_last_beat/kind=decerr``,
       ``top:test_update_window:test_reset_near_last_beat/kind=xlate``
     - Reset asserted at the offset, with the traffic of the second test.
   * - ``top:test_update_window:test_split_pass_invalidate/kind=okay``,
       ``top:test_update_window:test_split_pass_invalidate/kind=slverr``,
       ``top:test_update_window:test_split_pass_invalidate/kind=xlate``
     - INVALIDATE.TEXEL_CACHE written at the offset. One quad allocates the
       line, and the next quad's two pairs of lanes sit at the same place in
       the line and in a new line of the locked set, so its pass is split in
       two sub-passes. Either order of the sub-passes is accepted, as the
       specification allows. The quad that allocated the line takes the
       fill's outcome, and the split quad takes it too or returns OK. Run for
       OKAY, SLVERR and a translation fault only.
   * - ``top:test_update_window:test_split_pass_own_clear/kind=okay``,
       ``top:test_update_window:test_split_pass_own_clear/kind=slverr``,
       ``top:test_update_window:test_split_pass_own_clear/kind=xlate``
     - The tag stage's own clear point, timed as in the third test, with the
       quads of the previous test.
   * - ``top:test_update_window:test_split_pass_locked_first/kind=okay/action=invalidate``,
       ``top:test_update_window:test_split_pass_locked_first/kind=okay/action=own``,
       ``top:test_update_window:test_split_pass_locked_first/kind=slverr/action=invalidate``,
       ``top:test_update_window:test_split_pass_locked_first/kind=slverr/action=own``,
       ``top:test_update_window:test_split_pass_locked_first/kind=xlate/action=invalidate``,
       ``top:test_update_window:test_split_pass_locked_first/kind=xlate/action=own``
     - The split quad of the previous two tests with its pairs of lanes
       swapped, so that lanes 0 and 1 read the new line of the locked set,
       and no quad behind it on the line. The locked sub-pass is then looked
       up first and the line's sub-pass only after the clear point. The test
       asserts this order from the ports: the split quad returns OK, it does
       not park, and the line is fetched once after the clear. In the other
       order the split quad would take the fill's outcome, and with OKAY
       nothing would fetch the line again. Run with INVALIDATE.TEXEL_CACHE
       and with the own clear point, for OKAY, SLVERR and a translation
       fault. Only the offsets -4, 0 and +4 are run, because in this order
       the clear point waits for the allocating quad's FIFO entry and comes
       the same number of cycles after the last beat at every offset.

Every case checks each result against the model, and that the line is
fetched exactly once after its last beat (by the quads after the clear). It
compares the fault records (one LINE_BUS record per failing fill and one
parked record for a faulting quad in the FIFO) and the error counters with
what the ports showed: BUS_ERROR and XLATE_FAULT count the failing bursts and
walks, META_ERROR is 16 in the stalled tests and every other counter is zero.
PERF_RBEATS must equal the R beats taken and PERF_MISSES the line ARs plus the
faulting walks. After a clear point every reference count word must hold
zero. After a reset the test checks the request credits, zero counters, an
empty fault queue, no park slot in use and STATUS IDLE, and then fetches and
checks the same lines again. A case that hangs fails by the testbench's
watchdog, and a quad of the stalled tests that parks fails at once, except
in the split tests with a translation fault. There the test replays every
parked warp, and the allocating warp must park while the split quad may. A
failing offset does not stop the sweep: the test replays a parked warp, waits
for every result and goes on, and then reports every failing offset together.

Clear point against fills and refetches
=======================================

``test_clear_point`` builds two cases at the top level in which the tag
stage's line states, the miss table's output register and the data store's
head meet. The L2 model holds chosen fills, and for the second case it is
given the order in which to send beats. The cycle in which a refetch marks its
line PENDING is found by reading that tag line's state through its hierarchy
name (``state_q`` of the tag bank), and the flip is made in that cycle.

.. list-table:: Clear point tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``top:test_clear_point:test_refetch_watch_ends_on_close``
     - Line D is resident with a double-bit error in every word. 128 new
       lines, 16 ahead of D's quads in the footprint FIFO and 112 behind, are
       allocated with their fills held. The L2 model then sends every first
       beat and after that the last beats on 128 consecutive cycles in FIFO
       order, so the refetch's PENDING waits behind READY updates. D's state
       parity is flipped in the cycle in which PENDING lands. The refetch's
       own closing update must end the head's wait. Every result must match
       the model, DATA_DBE and REFETCH must read 1 and every other error
       counter 0, and the one refetch AR must go to D's recorded PA.
   * - ``top:test_clear_point:test_clear_point_waits_for_fill``
     - Sixteen lines whose fills are held lock one set. A line X is held the
       same way in a set of another tag bank, so that the next line there
       does not take the lowest way. A quad then allocates line A in slot S
       of X's set in the same sub-pass that stalls on the locked set. INVALIDATE.TEXEL_CACHE is written, the held
       fills end so that the footprint FIFO drains, and S's state parity is
       flipped while A's fill is still held. The L2 model holds that fill
       until INVALIDATE reads 0, or for about 600 cycles. Lines of A's set
       are then sent one at a time until one of them (B) is given S again, A's
       fill is let go, and B's own fill comes last. The clear point must wait
       for A's fill, so that B's quad reads B. Every result must match the
       model, every error counter must read 0 and no fault record may be
       made, because no lookup and no head check meets S between the flip and
       the clear.

A hang fails by the testbench's watchdog.

Refetch timing and two faults in one refetch
============================================

``test_refetch_timing`` measures when the refetch AR leaves, on an idle block
and behind a run of line fills that close on consecutive cycles, and puts a
second fault on the line of a refetch. Detection is not visible at the ports,
so the tests read it from the data store's rewind decision (``check_rewind`` of
``u_data``), which the testbench's injection module gives as the rewind probe.
The probe and the refetch AR handshake are both sampled at falling edges, and
the specification's latency is the AR cycle minus the probe's cycle. The
DATA_DBE counter flop is sampled too, and a count read before the probe's
cycle would mean that the probe is wrong.

The second fault is placed through the refetch entry's request word
(``word_q`` of ``u_refetch`` in the miss table), a fill entry's slot reference
(``entry_ref_q`` of the miss table) or a tag line's state parity. These cases
lie outside the single-fault model. Even so the block must not hang, every
quad must return either the model's data or the error result that the
specification gives for the line, and the error counters must follow the
error handling table.

.. list-table:: Refetch timing and double fault tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``top:test_refetch_timing:test_refetch_ar_after_detection``
     - First the traffic of
       ``top:test_clear_point:test_refetch_watch_ends_on_close`` without the
       state flip. D's double-bit error is found while the last beats of the
       112 fills behind it arrive, and fills close in every cycle from the
       detection to the refetch AR. Then, with nothing else in flight, one
       quad reads a fresh resident line E with a double-bit error in every
       word. In both cases the probe must show one detection, the refetch AR
       must be taken exactly the specification's refetch latency after it and
       go to the line's recorded PA, the line's quads must return the model's
       data, DATA_DBE and REFETCH must read 1 and every other counter 0. It
       runs in about 3 s.
   * - ``top:test_refetch_timing:test_refetch_word_lost_state_flip_on_close``
     - Each round reads a fresh resident line D, which has a double-bit error
       in every word, with one quad. Once the refetch AR is taken, two bits of
       the refetch entry's word are flipped, so the entry drops the beats and
       closes D with ERROR and the data flag. D's state parity is flipped at
       an offset of -3 to 8 cycles from the cycle in which the tag stage first
       shows that close. The quad returns the model's data after a second
       refetch (DATA_DBE 1, STATE_PARITY 1, REFETCH 2, META_ERROR 1, two
       refetch ARs), or DATA_ERROR with a FAULT_DATA record naming D
       (DATA_DBE 1, REFETCH 1, META_ERROR 1, one refetch AR).
   * - ``top:test_refetch_timing:test_refetch_word_lost_before_pending_state_flip``
     - Each round sends one quad on a new line L whose fill is held and flips
       L's state parity, so the head check counts STATE_PARITY and the
       refetch waits for the fill. Two bits of the refetch entry's word are
       flipped and the fill is let go. The fill closes L READY, and the entry,
       which never marked L PENDING, closes it with ERROR and the data flag.
       A first round stops there and must return DATA_ERROR. The others flip
       L's state parity again at an offset of -2 to 4 cycles from the cycle in
       which the tag stage shows the close, offset 0 last. The quad returns
       the model's data after a refetch for the second bad state
       (STATE_PARITY 2, REFETCH 1, META_ERROR 1), or DATA_ERROR with a
       FAULT_DATA record naming L (STATE_PARITY 1, META_ERROR 1, no refetch
       AR).
   * - ``top:test_refetch_timing:test_state_refetch_behind_bus_error_fill``
     - A quad waits at the FIFO head on a new line whose fill is held and
       ends in SLVERR. The line's state parity is flipped and the fill is
       let go at an offset of 0 to 15, 24 and 40 cycles from the flip, so
       that its last beat comes before, with and after the head check. The
       L2 model answers the refetch with OKAY. When the head check counts
       STATE_PARITY, the one refetch AR must come after the fill's last
       beat, BUS_ERROR, STATE_PARITY and REFETCH read 1, and the quad returns
       the model's data (BUS_ERROR is accepted). Without that count the quad
       must return BUS_ERROR with no refetch. The fill's LINE_BUS record is
       the only one.
   * - ``top:test_refetch_timing:test_state_refetch_behind_lost_fill_entry``
     - The same with the fill entry's slot reference made uncorrectable
       before its beats, so the fill closes the line with the data flag.
       META_ERROR takes the place of BUS_ERROR, and a DATA_ERROR quad has a
       FAULT_DATA record naming the line.
   * - ``top:test_refetch_timing:test_second_refetch_ahead_of_held_close``
     - Three faults on one line A, the case that the tag pipeline model found.
       A's state parity is flipped while its fill is held, so the first
       refetch R1 waits for the fill and marks A PENDING once the fill has
       closed it READY. R1 then loses its request word and closes A with
       ERROR and the data flag, while 6 or 16 other fills close on
       consecutive cycles and keep that ERROR in the miss table. A's state
       parity is flipped again, so the head asks for a second refetch R2.
       The rounds sweep the second flip from 24 cycles before R1's last
       beat to 19 after it, flip R1's word before its AR, and hold the
       run's last one to five fills back by one to six cycles. The order of
       A's updates is read from the update register of the line interface
       (``update_valid`` and ``update_state`` of ``line``). No PENDING may
       follow a PENDING before that refetch's close. With R2, the quad must
       return the model's data after R2's READY, A must end READY and a
       later quad on A must return the model's data (STATE_PARITY 2,
       REFETCH 2, META_ERROR 1). Without R2, the quad returns DATA_ERROR
       with a FAULT_DATA record naming A (STATE_PARITY 1, REFETCH 1,
       META_ERROR 1). At least one round must detect the second bad state
       before R1's ERROR reaches the update register. It runs in about 30 s.
   * - ``top:test_refetch_xlate:test_second_refetch_ahead_of_held_xlate_close``
     - The same order with a translation fault in place of the lost word. A
       quad on a new line A whose page faults waits at the FIFO head while
       A's walk is held, and A's state parity is flipped, so R1 waits for the
       fill. The walk faults and the fill closes A with ERROR and the
       translation flag. R1 has no recorded PA, so it marks A PENDING and
       walks again. That walk is held, a run of 6 or 16 fills is let go, and
       R1's walk is answered with the fault 2 cycles before to 5 cycles after
       the run's first last beat. The page is mapped from then on. A's state
       parity is flipped again 8 cycles before to 10 cycles after R1's walk
       response, so the head asks for R2, which walks without a fault and
       fetches. Most rounds leave one quiet R cycle in every two, three or
       six among the run's last beats. R1's close can then be taken in a
       quiet cycle and wait behind the bursts that complete after it, which
       is the state of the fault. Rounds with no quiet cycle, in which R1's
       ERROR follows the run's last completion, come last. A first
       round without a run gives the cycles from R1's walk response to its
       ERROR on a quiet R channel, and every round with a run must show that
       ERROR later and the second detection before it. The request is read
       from ``refetch_valid`` and ``refetch_ready`` of ``line`` and the flag
       from ``update_xlate``. The refetch entry must not be ready from R1's
       walk response until the cycle before R1's ERROR reaches the update
       register, R2's request must be taken in that cycle, and A's updates
       must be ERROR, PENDING, ERROR (both with the translation flag),
       PENDING, READY. The quad must return the model's data after R2's
       READY, with STATE_PARITY 2, REFETCH 2, XLATE_FAULT 2, no record,
       three walks of A's page and one refetch AR to A's PA after R2's walk,
       and a later quad on A must return the model's data. A parked quad
       fails the round and is replayed. It runs in about 20 s.
   * - ``top:test_refetch_beats:test_late_beats_after_lost_word_close``
     - A refetch R1 whose request word is lost while its R beats are still
       to come, and a second refetch R2 on another line behind it. Each
       round sends one warp with a quad on a resident line A and then one on
       a resident line B, both with a double-bit error in every word. The L2
       model holds R1's two beats one by one, and two bits of the refetch
       entry's word are flipped in the cycle of R1's AR or in the cycle
       after R1's first beat, so R1 closes A with ERROR and the data flag.
       B's detection then asks for R2. R1's beats are let go, with ARID 0x80
       and A's data, at set offsets from R1's AR and from B's detection (or
       300 cycles after R1's AR if B is not detected by then), the last one
       from 0 to 151 cycles after that anchor. R2's AR must come after R1's
       last beat, A's quad must return DATA_ERROR with a FAULT_DATA record
       naming A, B's quad the model's data, with DATA_DBE 2, REFETCH 2 and
       META_ERROR 1. The log shows per round whether R1's ERROR and B's
       detection came before R1's last beat, which is the case in question.
       That order is not required, because the specification leaves the
       time of R1's close open. It runs in about 25 s.

A round that hangs fails the test by the watchdog, and the rounds after it
do not run. Each round clears the texel cache at its end, so that a line left
with a bad state meets no later round.

Refetch watch in the cache bench
================================

After a rewind for a double-bit error or a bad state, the data store watches
the line's slot and reads the rewound entry again only once the refetch has
marked the line PENDING or closed it. The cache bench (``dv/unit/cache``) runs
the tag stage, footprint FIFO and data store with a modelled miss table or with
the real one, so the second event of each case can be put in the cycle that
matters. With the real miss table it reads the refetch's updates from the
update register (``update_valid``, ``update_index``, ``update_state`` and
``update_data_error`` of ``u_update``) and the refetch entry's wait for a fill
from ``state_q`` of ``u_refetch``. It makes the refetch entry's request word
(``word_q``) or a fill entry's slot reference (``entry_ref_q``) uncorrectable by
flipping two bits. Every pass is compared with the data the bench expects, no
reference may be left at the end, and a case that makes no progress for 3,000
cycles fails by the bench's watchdog.

.. list-table:: Refetch watch tests of the cache bench
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case and expected outcome
   * - ``unit:cache:refetch_watch_state_flip_at_pending``
     - Modelled miss table. A resident line takes a double-bit error, and its
       state parity is flipped in the cycle in which the refetch's PENDING
       reaches the tag stage. The head must go on when the refetch closes the
       line. Once the refetch ends READY (one refetch, DATA_DBE 1, no
       STATE_PARITY), and once in a bus error, so the quad returns BUS_ERROR
       (DATA_DBE 2, no STATE_PARITY).
   * - ``unit:cache:miss_table_refetch_watch_state_flip``
     - The same with the real miss table. The state parity is flipped in the
       cycle after the PENDING shows in the update register, and the
       refetch's READY must end the wait (REFETCH 1, DATA_DBE 1, no
       STATE_PARITY).
   * - ``unit:cache:miss_table_refetch_waits_past_fill``
     - A line's fill is held and its state parity flipped, so the refetch
       waits for the fill. The fill's READY comes before the refetch's PENDING
       and must not end the wait. No read of the rewound entry may come before
       the PENDING is in the update register (STATE_PARITY 1, REFETCH 1).
   * - ``unit:cache:miss_table_refetch_lost``
     - The refetch waits for a held fill and loses its request word
       meanwhile, so it closes the line with the data flag. The head stops
       waiting and the quad returns DATA_ERROR with one FAULT_DATA record
       naming the line (META_ERROR 1, REFETCH 0).
   * - ``unit:cache:miss_table_refetch_lost_state_flip``
     - As the previous case, and the state parity is flipped again in the
       cycle after the lost refetch's ERROR with the data flag is in the
       update register. That close must end the wait, the head check must
       find the second bad state, and the second refetch must read the line
       back good. The quad returns OK with no record (STATE_PARITY 2,
       META_ERROR 1, REFETCH 1, two refetch requests).
   * - ``unit:cache:miss_table_refetch_waits_past_fill_data_error``
     - The wait past a fill, with the fill's slot reference made
       uncorrectable, so the fill closes the slot with ERROR and the data flag
       while the refetch waits. The refetch's PENDING must come after that
       close, no read of the rewound entry may come before the PENDING, and
       the quad returns OK with no record (STATE_PARITY 1, REFETCH 1).
   * - ``unit:cache:refetch_waits_past_fill_data_error_late_pending``
     - Modelled miss table. The fill closes the slot with ERROR and the data
       flag while the refetch for the bad state waits, and the refetch's
       PENDING is held back by 200 cycles. The tag stage shows ERROR with the
       data flag at good parity for more than 100 cycles, which must not end
       the wait. The quad returns OK with no record (STATE_PARITY 1, one
       refetch).

The first three cases check the fix of DR-25 of the design review, and the
last three the fix of DR-28. The top-level cases with the same faults are under
Refetch timing and two faults in one refetch.

ECC recovery
============

The requirement is that no result is wrong and that every affected warp
completes within 600 cycles, with a single-bit error in one data-store word
read in 1,000 and a double-bit error in one in 10,000. The tests write the
errors into the data store's RAM model, into a resident line before the warp
that reads it is sent, or into a new line in the cycle after the fill port
shows each half. cocotb keeps only the last write to a handle in a time step,
and a read in that step still returns the old value, so two flips of one RAM
row in one step (word 0 and word 1 of a bank, or an error taken out and another
put in) go through ``StepDataStore``, which starts each flip from the value
written earlier in the step. The model knows nothing of the injection, so
every result is compared with the value the line holds in memory. At the end every error
counter is read and compared with the exact count that the counter rules of
the interface specification give, and a counter of an error that was not
injected must read zero.

.. list-table:: ECC recovery tests
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Expected
     - Test
   * - single-bit error in all 16 words of a resident line, read by a warp of
       eight quads
     - DATA_SBE equal to the model's count of corrected words over the passes
       (``CacheCounters``), no fetch
     - ``top:test_ecc:test_data_single_bit``
   * - double-bit error in all words of a resident line
     - DATA_DBE 1, REFETCH 1, one refetch AR to the recorded PA, no walk,
       600 cycles from beat 0
     - ``top:test_ecc:test_data_double_bit_resident``
   * - double-bit error in an isolated warp's own new line as it lands
     - DATA_DBE 1, REFETCH 1, one refetch AR, 600 cycles from the acceptance
       of beat 0 to the last result
     - ``top:test_ecc:test_data_double_bit_fill``
   * - the same on a BC7 and on a BC6H_SF16 texture of builder blocks
     - as above, with the figure printed for each format
     - ``top:test_ecc:test_data_double_bit_fill_bc7``,
       ``top:test_ecc:test_data_double_bit_fill_bc6h``
   * - double-bit error while eight walks to other pages are outstanding
     - DATA_DBE 1, REFETCH 1, the refetch AR ahead of every walk answer, 600
       cycles from detection to the last result
     - ``top:test_ecc:test_data_double_bit_busy_tlb``
   * - double-bit error written again after each refetch
     - DATA_DBE 3, REFETCH 2, DATA_ERROR and a FAULT_DATA record for the quad
     - ``top:test_ecc:test_data_double_bit_persistent``
   * - streaming run at the required error rates
     - see below
     - ``top:test_ecc_rate:test_data_error_rate``
   * - 16x anisotropic trilinear warps in every slot, run three times after
       a reset: without errors, with a double-bit error in one new line of
       the measured warp, and in two of its new lines
     - DATA_DBE and REFETCH 0, 1 and 2, every AR and result before the first
       refetch AR as in the run without errors, the measured warp's last
       result at most 600 cycles later than without errors, time from
       detection reported, every refetch AR at the refetch latency after its
       detection unless the refetch entry was busy, and every run drained
       with all 392 results checked against the model
     - ``top:test_ecc_rate:test_anisotropic_recovery``

The streaming run sends 5,000 measured warps of bilinear and trilinear quads,
a fifth of them on new tiles and the rest on a pool of 32 resident tiles, with
the 256-cycle L2 latency. Errors are drawn for every word that a measured
quad reads, at exactly 1/1,000 and 1/10,000. The RAM model keeps an error
until the word is written again, so the test takes a single-bit error out
once the warp that drew it has all its results, and before another error goes
into the same word, because two errors in one word would make a double-bit
error the rate does not ask for. Words read by other warps in the meantime
still see it, so more than one read in 1,000 meets a single-bit error. An
error drawn for a line that has not landed yet, or for a word whose
double-bit error has not been found yet, is not injected. The test checks the
errors drawn against the rates within five standard deviations and the errors
injected within four.
The run must show at least 20 detections, REFETCH must equal DATA_DBE and the
number of refetch ARs, DATA_SBE must be nonzero and every other counter zero.
Every result must match the model, and the worst time from detection to the
affected warp's last result must be at most 600 cycles.

Both recovery tests take every detection from the rewind probe and pair the
detections with the refetch ARs in order. This works because the data store
reads nothing after a rewind until its refetch has started, and the refetch
entry takes one request at a time. A refetch AR that comes later than the
refetch latency after its detection is reported. It must have waited for the
refetch entry, so the previous refetch's last R beat must have come in or
after the detection cycle, and the warp's time is counted from the probe's
detection, not from the AR.

The specification measures the streaming time with the shader keeping every
warp slot in use. A slot whose credit comes back while another warp is being
sent stays empty until that warp's last beat, because the request port takes
one beat per cycle, so the test checks the shader rather than a slot count.
Before the measured warps it sends 44 warps without errors and after them 64
more, and it asserts two conditions for every detection:

* the detection comes after the beat 0 of the 32nd warp was accepted, so
  every slot has been filled once,
* from the detection to the affected warp's last result, there is no cycle in
  which the request port is idle while the shader has held a request credit
  for two cycles or more.

In ``test_parity`` the cases of the request RAM (REQ_DBE 1), a footprint FIFO
payload (FIFO_DBE 1), the reference count and the miss entry (META_ERROR 1)
and a bad state at the FIFO head (STATE_PARITY 1, REFETCH 1) check every error
counter exactly. The tag parity, the other state parity and the side-array
cases check only that their counter moved, because the number of lookups or
entries that meet the bad word depends on timing that the specification
leaves open.

Random initial values
=====================

Flops and RAM words without a reset start from random values. The top level
and all eight unit benches are built with ``--x-initial unique`` and
``--x-assign unique`` and run with ``+verilator+rand+reset+2`` and a seed. In
a bench Makefile the seed is ``RESET_SEED``, which is the bench's cocotb seed
unless it is set. At the top level it is the seed of the simulation, which is
the run's seed (``--seed``) except for the modules listed in ``SEED_RUNS``. A
bench that fed an unwritten RAM word or an unloaded register into a control
signal or a valid output would then see a wrong result, a false parity or ECC
error or a checker failure.

The values are drawn once, at time zero. A unit bench runs all its tests in
one simulation, so only its first test starts from them and every later test
starts from what the earlier ones left. ``dv/run.py`` therefore runs the tests
listed in ``FRESH_RUNS`` again, each alone in a simulation of its own, once
for every reset seed of its bench. These runs start once the bench's own run
has built the model and left its results. Such a case is named
``unit:<bench>:<test>/reset_seed=<n>``, so the case of the main run keeps its
name.

.. list-table:: Unit tests run alone under reset seeds
   :header-rows: 1
   :widths: 12 70 18

   * - Bench
     - Tests
     - Reset seeds
   * - ``addr``
     - ``test_unloaded_data``
     - 1, 2
   * - ``cache``
     - ``random_traffic``, ``random_errors``, ``miss_table_random_errors``,
       ``corner_texel_shares_bank``, ``fifo_payload_error_with_line_errors``,
       ``invalidates_under_traffic``, ``one_cycle_reset``
     - 3, 5, 7
   * - ``ctrl``
     - ``hold_before_arrival``, ``cancel_before_arrival``,
       ``request_ram_errors_wait_for_records``, ``results_wait_for_credits``,
       ``fault_parks_warp``, ``reset_values``
     - 1, 2, 3
   * - ``dsc``
     - ``block_enable_sequence``
     - 1, 2, 3
   * - ``filter``
     - ``status_and_null``, ``bilinear_border``, ``cube_corners``,
       ``unwritten_border_entries``, ``one_cycle_reset``
     - 3, 5, 7
   * - ``miss``
     - ``random_start``
     - 1, 2, 3, 4
   * - ``utlb``
     - ``random_start``
     - 1, 2, 3, 4

These are the tests that meet the state a unit must load before it reads it.
In the addressing unit that is its stage registers under random idle data, in
the texel cache its tag lines, FIFO words and data rows under random traffic,
errors and invalidates and after a one-cycle reset, and in the filter its
border colour RAM, with entries that were never written. The control tests
meet the request RAM and slot state under hold, replay and cancel before all
beats have arrived, request RAM errors, the result skid and credits, the park
state of the fault manager and the register reset values. The descriptor
cache test meets its payload RAMs, level sums and pin counts on the first
quads after the block's configuration sequence. The miss table and micro-TLB
tests meet the refetch word, the recorded addresses, the TLB entries and the
walks from their random start values and across a reset in mid-traffic. The
``lod`` bench has none. At the top level ``SEED_RUNS`` holds two modules.
``test_idle_inputs`` runs as four simulations on different seeds (see Idle
inputs), and ``test_first_use`` is also in ``SPLIT_MODULES``, so each of its
cases runs alone from the random values of power-on, on two seeds (see First
use after reset).

Verilator can evaluate the flops once at time zero from their random values,
as if the clock had risen, with a random value on ``rst_n``. The bench tops of
``cache``, ``ctrl``, ``dsc`` and ``filter`` therefore hold the units' reset at
that evaluation (``unit_rst_n``). The top level writes ``rst_n`` low as an
immediate write before its clock starts. A deposit would reach the design only
at the first edge, and that edge would run on the random start values. The
checkers of the front end, the registers, the miss table and the micro-TLB
check their reset-output rules (``!rst_n |=> ...``) only once a first edge
with ``rst_n`` low has set the flag of their ``abt_reset_seen`` helper,
because an edge before it follows no reset.

Specification checks
====================

The modules ``test_spec_registers`` and ``test_spec_sampling`` check the rules
of the interface specification that a customer would look at first, each with a
directed case at the rule's limit. Results are still compared with the model by
the scoreboard. Where a rule is simple enough, the test also works out the
expected value from the specification by itself (the border colour of a lane
that reads only border texels, lambda of a SAMPLE_LOD lane, the level layout of
the 20x10 example and the line address of a texel), so that the model and the
design cannot agree on the same mistake. The tests take the names that
``dv/run.py`` prints.

``test_spec_rules`` holds rules whose situation depends on the order of two
events, so each of its tests logs the cycles that show the situation was
reached. The COUNTER_CHANGED test finds the edge at which a BUS_ERROR count sets
the bit from the ``irq`` pin in a round without a clear, then places the
IRQ_CLEAR access phase from two cycles before that edge to two after it, with
the failing fill let go at the same cycle of every round. The IDLE test reads
STATUS while the L2 model holds the table fetch, because ``finish`` waits for
every burst before it reads IDLE. The module runs in about 5 s.

.. list-table:: Rules and the tests that check them
   :header-rows: 1
   :widths: 62 38

   * - Rule
     - Test
   * - Every register reads its reset value, PARK_INFO.VALID is clear and
       PERF_CYCLES counts every cycle from reset
     - ``top:test_spec_registers:test_reset_values``
   * - RW fields keep exactly their bits and reserved bits read zero, RO
       registers ignore writes without PSLVERR, WO registers read zero,
       ``paddr[1:0]`` is ignored, and every unmapped word reads zero with
       PSLVERR and ignores a write with PSLVERR
     - ``top:test_spec_registers:test_access_types``
   * - COUNTER_CHANGED is set only by a counter whose COUNTER_IRQ_ENABLE bit
       is set, stays set until IRQ_CLEAR bit 1 is written, FAULTQ_NONEMPTY
       follows the queue, and ``irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` from
       the cycle after the access phase
     - ``top:test_spec_registers:test_interrupt_set_mask_clear``
   * - PERF_QUADS counts every result beat, null and DESC_ERROR beats
       included, PERF_HITS and PERF_MISSES match the model, PERF_RBEATS
       matches the R channel, DESC_ERROR and BUS_ERROR count their events,
       any written value clears a WC counter, a null beat fetches nothing, and
       one descriptor and one sampler fetch serve every quad, descriptor first
     - ``top:test_spec_registers:test_counters_count_and_clear``
   * - With CTRL.ENABLE clear, beats are accepted and the 32 request credits
       returned but no quad is issued, clearing it lets issued quads complete
       and holds later ones, and STATUS.IDLE is clear while warps wait
     - ``top:test_spec_registers:test_ctrl_enable``
   * - INVALIDATE bits are W1S, reserved bits start nothing, a busy bit reads 1
       and sets STATUS.INV_BUSY until its invalidate completes, and each of
       the texel cache, TLB and descriptor cache invalidates works alone
     - ``top:test_spec_registers:test_invalidates_one_at_a_time``
   * - Descriptor 0xFFFF and sampler 0xFFF are fetched from the right 64-byte
       blocks across the carry into the high base registers, the largest
       counts are accepted, a lower count applies to the next lookup, and a
       new base applies after a descriptor cache invalidate
     - ``top:test_spec_registers:test_table_bases_and_counts_at_limits``
   * - Without result credits the block takes 32 warps and sends nothing, 255
       credits (also given from the first cycle after reset) give exactly 255
       results, no result is sent without a credit, and ``m_axi_rready``,
       ``mmu_rsp_ready`` and ``pready`` stay high outside reset
     - ``top:test_spec_sampling:test_credits_under_back_pressure``
   * - A warp's request credit comes back in the cycle after its beat 7
       result
     - ``top:test_spec_sampling:test_request_credit_after_beat_7``
   * - A border texel takes the border colour in every channel of every
       format, NaN borders give 0x7E00, a -0.0 border gives +0.0, an infinite
       border texel of weight zero gives NaN, and a cube ignores the address
       modes, also for an infinite direction
     - ``top:test_spec_sampling:test_border_colour_every_format``
   * - lod_bias, min_lod and max_lod at their limits, saturating shader LOD and
       bias values, the magnification boundary at lambda 0, 16 probes from an
       infinite gradient, and address_w ignored by 2D views
     - ``top:test_spec_sampling:test_lod_bias_and_clamp_limits``
   * - 1x1 and odd-sized levels under every address mode with linear and
       trilinear filters, a 1x1 level gives its one texel whatever the
       weights, and the 20x10 example has the documented level offsets and
       stride
     - ``top:test_spec_sampling:test_small_and_odd_levels``
   * - 16384-texel levels with 15 levels, 2048 layers, a 16384 cube, and
       bases whose layers or lines wrap past 2^48, with the line of a named
       texel fetched at the address the layout rule gives
     - ``top:test_spec_sampling:test_largest_textures``
   * - NaN, infinite, denormal and large RG16F, RGBA16F and R32F texels,
       including R32F values from 2^16 up, under nearest, linear and
       trilinear filters
     - ``top:test_spec_sampling:test_special_texels``
   * - The low four PPN bits of a 64 KiB page are ignored
     - ``top:test_spec_sampling:test_64k_page_ignores_low_ppn_bits``
   * - A COUNTER_CHANGED set event and an IRQ_CLEAR write that take effect in
       the same cycle leave the bit set, a clear one cycle later clears it
     - ``top:test_spec_rules:test_counter_set_and_clear_same_cycle``
   * - A replayed warp keeps its age: replayed while two younger warps wait
       with CTRL.ENABLE clear, it returns all eight results before theirs
     - ``top:test_spec_rules:test_replay_keeps_age``
   * - A fill whose walk has answered before a TLB invalidate, held on AR or
       with its R beats held, reads the old frame after the page has moved,
       and a later miss on the page walks again and reads the new frame
     - ``top:test_spec_rules:test_fill_keeps_translation_across_tlb_invalidate``
   * - STATUS.IDLE reads 0 with no warp slot in use while a descriptor and
       sampler prefetch, a sampler prefetch alone or a descriptor prefetch
       waiting on AR is outstanding, and 1 once it has ended
     - ``top:test_spec_rules:test_idle_clear_with_table_fetch_outstanding``

Idle inputs
====

The block may use the data of an input only in a cycle in which its valid
says so, and only the lanes the mask enables. ``test_idle_inputs`` checks that
nothing else reaches a result, a record or a counter. With the environment
option ``idle_noise`` set to a seed, every driver writes random values in each
cycle in which it leaves its valid low:

.. list-table:: Inputs driven at random while idle
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Fields, and when
   * - Request
     - ``req_warp_id``, ``req_beat``, ``req_op``, ``req_desc_index``,
       ``req_samp_index``, ``req_lane_mask``, ``req_coord_s``,
       ``req_coord_t``, ``req_coord_r``, ``req_lod`` and ``req_grad``, while
       ``req_valid`` is low
   * - AXI R channel
     - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp`` and ``m_axi_rlast``,
       while ``m_axi_rvalid`` is low
   * - MMU response
     - ``mmu_rsp_id``, ``mmu_rsp_ppn``, ``mmu_rsp_page_size`` and
       ``mmu_rsp_fault``, while ``mmu_rsp_valid`` is low
   * - APB
     - ``paddr``, ``pwdata`` and ``pwrite`` while ``psel`` is low, with
       ``penable`` low as well, and ``pwdata`` through a read. The port has
       no ``pstrb`` or ``pprot``.

On every beat the shader driver also replaces the coordinates, LOD and
gradients of each lane outside the mask with random words, nearly half of
them NaN, infinity, zero or denormal patterns. A beat with an empty mask looks
nothing up, so it also gets a random op, descriptor index and sampler index.
The coordinates of a masked lane still feed the quad's derivatives, so the
driver writes the words it drove back into the beat and the model takes them
from there. ``m_axi_arready`` and ``res_credit`` keep their usual behaviour.

Cocotb keeps only the last write to a signal in a time step, so each driver
writes its noise in its own loop, in a cycle in which it has already decided
to leave valid low, and a transfer is never overwritten. For APB we take over
the transfer loop of the cocotbext-apb master when the option is set (same
timing, noise in the idle cycles), and ``env.access`` and the timed APB write
stop the noise while they drive the pins themselves. Without the option every
driver behaves as before.

``test_idle_noise_traffic`` sends 128 warps over twelve textures of every
format in 2D, array and cube views on 4 KiB and 64 KiB pages, with eight
samplers that give nearest, bilinear, trilinear and anisotropic filtering and
every address mode. Beats take every op and partial or empty masks, and the L2
model answers after 30 to 180 cycles, out of order and with interleaved
beats. A software coroutine reads and writes registers and invalidates the
caches in between. At the end every error counter and the fault queue must
read zero, PERF_QUADS must equal the results and PERF_RBEATS the R beats
taken. ``test_idle_noise_errors`` runs the same kind of traffic with SLVERR or
DECERR on the 64-byte block of two descriptors, followed by one warp of eight
SAMPLE_LOD beats on those two, so at least eight results are DESC_ERROR. The
software coroutine reads the records as they come, and they are compared with
the model's as a set, because warps can pass each other. A SAMPLE_LOD beat
then reads an unmapped page and its warp parks while other warps run. The test
checks that exactly one warp is parked and checks its record, PARK_INFO and
PARK_ADDR. It then maps the page and writes REPLAY, and every result must
match with no further record. At the end no park slot may be in use and the fault queue
must be empty. BUS_ERROR must equal the failing table fetches on the R
channel, XLATE_FAULT the faulting walk responses and DESC_ERROR the
DESC_ERROR results, every other error counter must read zero, and PERF_QUADS
and PERF_RBEATS are checked as in the first test.

A watcher samples the pins at every falling edge outside reset. It fails a
test when a port had 200 idle cycles or fewer, when the idle data changed in
fewer than 90% of them, when the request port carried 100 masked lanes or
fewer or when PENABLE was high without PSEL, so a run in which the noise did
not reach the block cannot pass.

``dv/run.py`` runs the module as four simulations, named ``seed1`` to
``seed4``, and simulation k takes the run's seed plus k (12346 to 12349 by
default). The seed is cocotb's random seed, from which both tests draw their
stimulus and noise, and also ``+verilator+seed``, so with ``--x-initial
unique`` and ``+verilator+rand+reset+2`` the flops without a reset start from
different values in each simulation.
=======
First use after reset
=====================

The top level is built with ``--x-initial unique`` and run with
``+verilator+rand+reset+2`` and a seed taken from ``dv/run.py --seed``, so
every flop without a reset and every RAM word starts at a random value that
changes with the seed. ``test_first_use`` uses every resource that the
interface specification names for the first time after a reset. A unit that
reads a word before it has been written, or a control flop that relies on its
initial value, then gives a wrong result, status, record or counter, and the
scoreboard or the case catches it. Every case checks each result against the
model, the fault records unit by unit as under Fault corners, and every error
counter. BUS_ERROR, XLATE_FAULT and DESC_ERROR must equal the failing bursts,
faulting walks and DESC_ERROR results that the ports showed since the reset,
and the other counters must read zero unless the case injects their errors.
Most cases end with ``finish``, so every warp slot, fill and walk must be free
and STATUS must read IDLE at the end.

Each case runs twice, as the table below pairs them. The first test starts from
the first reset of its simulation, and its ``test_busy_reset_then_`` twin runs
the same case after a reset in mid-traffic. That reset comes with four warps
parked, the fault queue full and overflowed, a refetch held at the L2 model,
eight walks held at the MMU model and 120 line fills held as well, so that
every miss entry is in use. The new lines of those fills are spread over the
sets of every tag bank as ``tiles_in_set`` places them, so that no set locks
all its ways and stops the lookups before the fills have gone out. It lasts
one, two or five cycles, chosen from the seed. Its first cycle is the access
phase of the first of back-to-back reads of every mapped register and of the
unmapped words beside them, which must return the reset values of the register
map (PERF_CYCLES at most 2 in the first cycle and then rising with the cycles
between reads). While the reads run, every ready output must be high and
``irq``, ``res_valid``, ``m_axi_arvalid`` and ``mmu_req_valid`` low, and the 32
request credits must come on consecutive cycles, the first of them no later
than the fourth cycle.

The shader ports can be used in the first cycle after reset, and
``test_busy_reset_first_cycle_ports`` does so with a result credit in that
cycle and beat 0 of a warp on the first request credit. An R beat or a walk
response cannot be sent then, because no burst or walk is outstanding and such
a response would be a protocol violation. That case checks instead that
``m_axi_rready`` and ``mmu_rsp_ready`` are high from the first cycle on, and
that the lines and pages that were in flight at the reset are fetched and
walked again from the reset state without a refetch.

Every case is its own cocotb test, so that a runner that gives each test
function its own simulation runs them side by side, and each of them then
starts from its own random power-on state. When the module runs as one
simulation, only its first test starts from power-on. The later ones start
from whatever the earlier tests left in the RAMs and in the flops without a
reset, which the block must not rely on either.

.. list-table:: First use after reset
   :header-rows: 1
   :widths: 62 38

   * - Case
     - Test
   * - every register read back to back from the first cycle after the first
       reset of the simulation, before any write, and again after a one-cycle
       reset, then one warp
     - ``top:test_first_use:test_registers_first_cycles``
   * - 32 warps, every beat a different quad of any op, accepted with
       CTRL.ENABLE clear, so that every warp slot and request credit is taken
       once before any quad issues. One beat of each warp has an index error,
       and the 32 records must name 32 different warp slots. The same warp
       ids then run once more.
     - ``top:test_first_use:test_warp_slots_first_use``,
       ``top:test_first_use:test_busy_reset_then_warp_slots``
   * - 192 new lines, twelve in each set so that no set locks all its ways,
       with every fill held until 128 are outstanding (one per ARID) and then
       answered in a random order with interleaved beats. The
       first line of the first quad lands with a double-bit error in every
       word, so the first refetch after the reset starts with other fills in
       flight. PERF_MISSES, PERF_RBEATS, the refetch AR to the line's PA,
       DATA_DBE 1 and REFETCH 1.
     - ``top:test_first_use:test_line_fills_first_use``,
       ``top:test_first_use:test_busy_reset_then_line_fills``
   * - the first line read after the reset lands with a double-bit error, with
       three warps of new lines behind it. Then a line whose fill ends in
       SLVERR has its state parity flipped while its quads wait behind a slow
       fill, and is refetched from the repaired memory (one LINE_BUS record,
       BUS_ERROR 1, STATE_PARITY 1, REFETCH 2, two refetch ARs).
     - ``top:test_first_use:test_refetch_entry_first_use``,
       ``top:test_first_use:test_busy_reset_then_refetch_entry``
   * - the first TLB miss and hit on a 4 KiB page, then on a 64 KiB page from
       another of its 4 KiB pages, with no walk for either hit. After a reset,
       twelve misses on new pages of both sizes while the MMU model holds every
       walk must put out exactly eight, with walk ids 0 to 7, and the pages
       walked must be the pages used. After one more reset, 32 new pages fill
       every TLB entry with exactly 32 walks and are then used again from
       other lines. The entry to replace is free, so that second pass may
       walk, but at most once per page.
     - ``top:test_first_use:test_walks_first_use``,
       ``top:test_first_use:test_busy_reset_then_walks``
   * - the empty head, the first record read from the head, then 62 records
       from the descriptor cache in every rejection the tables allow and one
       LINE_BUS record fill the queue without OVERFLOW. A 65th record is
       dropped (FAULTQ_OVERFLOW 1), and the 64 are drained and compared
       before CLEAR_OVERFLOW.
     - ``top:test_first_use:test_fault_queue_first_use``,
       ``top:test_first_use:test_busy_reset_then_fault_queue``
   * - REPLAY and CANCEL written to every park slot before any warp has
       parked, and to the eight free slots while eight warps are parked. All
       are ignored, and the warps that park later in those slots must stay
       parked. All 16 slots are then used once, PARK_INFO and PARK_ADDR are
       checked against the records, a 17th fault returns XLATE_FAULT, half of
       the warps are replayed after the fix and half cancelled, and every park
       register of a freed slot reads zero.
     - ``top:test_first_use:test_park_slots_first_use``,
       ``top:test_first_use:test_busy_reset_then_park_slots``
   * - each INVALIDATE bit, and the three together, written as the first write
       after a reset, which must complete with nothing fetched or walked, each
       followed by one warp. Then 64 descriptors and 64 samplers each looked up
       for the first time, with one failing descriptor block and one failing
       sampler block. The first three warps are accepted with CTRL.ENABLE
       clear while the L2 model holds every table fetch, so their fetches are
       prefetches and must take every descriptor and sampler fetch ID, with
       exactly 16 of each outstanding. They make no record, while BUS_ERROR
       counts every failing burst.
     - ``top:test_first_use:test_table_caches_first_use``,
       ``top:test_first_use:test_busy_reset_then_table_caches``
   * - 256 new lines, 16 in each set of each tag bank as ``tiles_in_set``
       places them, so that every line of the texel cache can be taken without
       a victim (PERF_MISSES 256, PERF_HITS 0), then the same lines again in
       another order. The victim way is free, so the second pass is only held
       to PERF_HITS and PERF_MISSES adding up to the lookups and PERF_MISSES
       equal to the line fills.
     - ``top:test_first_use:test_cache_lines_first_use``,
       ``top:test_first_use:test_busy_reset_then_cache_lines``
   * - the register reads after a reset in mid-traffic with a result credit in
       the first cycle and beat 0 on the first request credit, then the lines
       and pages that were in flight at the reset
     - ``top:test_first_use:test_busy_reset_first_cycle_ports``

One-cycle resets at port events
===============================

The specification allows a reset of one cycle at any edge, with traffic in
flight. It is the hardest reset for the bound checkers, because at the first
edge after it a ``$past`` reaches the reset edge, where the flops still showed
their values from before the reset. ``test_reset_points`` places one-cycle
resets at chosen edges around events at the ports. A watcher reads the ports at
every falling edge, so it sees the values that the next rising edge samples,
and drives ``rst_n`` low either for that edge, where the event is then not
taken, or for the edge after it. Each point takes its event at an occurrence
drawn from the seed, so that the resets find the pipelines in different
states.

Before each reset the test sends mixed warps: 16x anisotropic trilinear and
bilinear quads of a 256x256 RGBA8 texture with nine levels, quads of an RGBA16F
cube, of a BC7 texture and of a BC1 array, quads of lines whose fills end in
SLVERR or DECERR, quads of pages that fault, and quads that the descriptor
cache rejects (reserved op, index, and invalid or failing descriptors and
samplers). Warps that fault park and stay parked, so parks are in flight at
the reset too. A point whose event is rare gets a larger share of the quads
that cause it. The latencies, ready rates and credit rate of the port models
are drawn from the test's fixed seed.

After each reset the test does what software does after any reset, and then
checks the block from its reset state:

* the control, status, table, interrupt, fault queue and park registers and
  the performance counters other than PERF_CYCLES must read their reset
  values, ``irq`` must be low, every error counter must read zero, and the 32
  request credits must come on consecutive cycles, the first no later than the
  fourth cycle,
* the tables and counts are written again, and every interrupt source is
  enabled, so that ``irq`` is in use when the next reset comes,
* the last three warps sent before the reset are sent again, so the lines and
  pages in flight at the reset are fetched and walked again. A warp with two
  failing lines and a rejected quad follows, then a warp whose beat 2 faults
  and parks, and two warps of new quads. The parked warp is replayed after its
  pages are mapped, or cancelled, in turn from point to point,
* every result is compared with the model. The fault records are compared unit
  by unit with the model's, one LINE_BUS record per failing fill and the one
  parked record. BUS_ERROR, XLATE_FAULT and DESC_ERROR must equal the failing
  bursts, faulting walks and DESC_ERROR results since the reset, the other
  error counters must read zero, and PERF_QUADS and PERF_RBEATS must equal the
  results and R beats since the reset. STATUS must read IDLE at the end.

The next point starts from that state, so the points of one test follow each
other in one simulation. A checker that fires stops the simulation, and with
it the test.

.. list-table:: One-cycle reset tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Resets
   * - ``top:test_reset_points:test_reset_at_fill_beats``
     - At the first and the last R beat of a line fill, and at a beat and the
       last beat of a fill that ends in SLVERR or DECERR, each at the beat's
       edge and the edge after it.
   * - ``top:test_reset_points:test_reset_at_memory_events``
     - The same two edges of an AR handshake, of the AR and both beats of the
       refetch that follows a double-bit error in every copy of a resident
       line, and of R beats of descriptor and sampler fetches, good and
       failing. The descriptor cache is invalidated first, so that the
       fetches come.
   * - ``top:test_reset_points:test_reset_at_port_events``
     - The same two edges of a walk request handshake, a walk response, a
       faulting walk response, a ``res_credit`` pulse, a request beat (any
       beat and beat 0), a result beat (any beat and beat 7) and a
       ``req_credit`` pulse.
   * - ``top:test_reset_points:test_reset_at_register_accesses``
     - The access edge of an APB access and the edge after it, for a write of
       CTRL.ENABLE while issue is stopped, a write clearing it in traffic, an
       INVALIDATE of all three bits, PARK_CMD REPLAY and CANCEL of a parked
       warp, FAULTQ_POP with records queued, and reads of ID and PERF_QUADS.
       The access is ignored at its own edge and undone at the edge after, so
       the registers read their reset values. The read of ID must return the
       ID.
   * - ``top:test_reset_points:test_reset_at_access_setup``
     - The same accesses with the reset at their setup edge. The access phase
       then waits through the reset cycle with PREADY low and completes in the
       first cycle after reset, so it acts on the reset state. CTRL must read
       1 after the write of CTRL.ENABLE, the invalidate must run to its end,
       and PERF_QUADS must read zero.
   * - ``top:test_reset_points:test_reset_during_reset_credits``
     - A reset at the edge after a fill's last beat, then a second one-cycle
       reset at the 1st, 2nd, 10th or 32nd request credit that follows, at its
       edge or the edge after. Then two one-cycle resets two and three edges
       apart, the first after a fill's last beat, a walk response or a result
       beat.
   * - ``top:test_reset_points:test_reset_at_random_edges``
     - Twelve resets at random edges, 20 to 1,500 cycles into mixed traffic.

Test names and the test index
=============================

``dv/run.py`` prints one line per test case, ``PASS`` or ``FAIL`` followed by
the case's name, and ends with the count. It has no option that lists the
cases without running them, so the names below follow the rules by which the
runner and cocotb form them. A top-level case is
``top:<module>:<test>`` and a unit bench case ``unit:<bench>:<test>``, where
the test is the cocotb function's name. A parametrized test gives one case per
value, named as cocotb names it
(``top:test_update_window:test_invalidate_stalled_quad/kind=okay``). A
module in ``SEED_RUNS`` gives each case once per simulation, with the
simulation after the module
(``top:test_idle_inputs.seed1:test_idle_noise_traffic``). A unit test in
``FRESH_RUNS`` gives one more case per reset seed, with the seed after the
test (``unit:miss:random_start/reset_seed=1``).

The runner adds lines of its own when a job fails as a whole. It prints
``top:build`` when the top level does not build, and ``unit:<bench>:make`` or
``unit:<bench>:results`` when a bench's make fails or leaves no results, with
``/reset_seed=<n>`` added for a run under a reset seed. A top-level simulation
that stops early or does not run gives a line under its own name, which is
``top:<module>``, ``top:<module>.<test>`` for a module in ``SPLIT_MODULES``
(one simulation per test function) or ``top:<module>.seed<k>`` for a module
in ``SEED_RUNS``. One that ends without a results file gives
``top:<module>:results``, or ``top:<module>.seed<k>:results``.
``make gatesim`` prints its cases as ``gate:<module>:<test>``.

The suite holds 504 cases, 244 at the top level and 260 in the unit benches,
67 of those the runs under reset seeds. ``make gatesim`` runs
``gate:test_gate_bilinear:test_bilinear_rgba8_misses`` on the whole-block
netlist, and on the netlists of three units seven cases of the micro-TLB
bench, five of the descriptor cache's and six of the addressing unit's.

The index gives every case, what it checks and the section of the interface
specification or the design review row (DR-n) that it covers. A case marked
"microarchitecture" checks a figure or mechanism that the interface
specification leaves open. Where a case is described earlier in this
document, the index names that section.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``top:test_bptc:test_bc7_directed_blocks``
     - Every directed BC7 block of the builder, each texel nearest and the
       block bilinear, with and without sRGB, and every ``bc7`` point
     - BC7 and BC6H, Texel conversion
   * - ``top:test_bptc:test_bc6h_uf16_directed_blocks``
     - Every directed BC6H block of the builder as BC6H_UF16, and every
       ``bc6h/uf16`` point
     - BC7 and BC6H, Texel conversion
   * - ``top:test_bptc:test_bc6h_sf16_directed_blocks``
     - The same as BC6H_SF16
     - BC7 and BC6H, Texel conversion
   * - ``top:test_bptc:test_bptc_views_and_filters``
     - Random blocks of BC7, BC7 sRGB and both BC6H formats in 2D, 2D array and
       cube views, nearest, bilinear, trilinear and 16x anisotropic
     - BC7 and BC6H, Filtering, Cube seams and corners
   * - ``top:test_bptc:test_bptc_border_and_mirror``
     - The same variants under CLAMP_TO_BORDER and MIRROR, footprints far
       outside the texture
     - BC7 and BC6H, Texel coordinates
   * - ``top:test_bptc:test_bptc_random_traffic``
     - Random quads of every op and view on the three formats, with pauses,
       result back-pressure, memory latency and scattered pages
     - BC7 and BC6H, Ordering and shared resources
   * - ``top:test_bptc:test_reserved_blocks``
     - Reserved BC7 and BC6H blocks among valid ones return OK with zero
       colour, no error counter moves and no record is written
     - BC7 and BC6H, Errors
   * - ``top:test_bptc:test_negative_infinity_bilinear``
     - Both -Inf blocks of BC6H_SF16 in bilinear and nearest samples give -Inf
       and, with a zero weight on an infinite texel, NaN
     - BC7 and BC6H, Filtering
   * - ``top:test_bptc:test_bptc_descriptor_errors``
     - srgb on either BC6H format and format codes 13 to 15 give DESC_ERROR
       with FAULT_DESC_INVALID records, srgb on BC7 is valid
     - Descriptor, Errors
   * - ``top:test_clear_point:test_refetch_watch_ends_on_close``
     - The refetch's own close ends the head's watch when its PENDING lands
       with a bad state behind 128 READY updates (Clear point against fills and
       refetches)
     - Data store errors, DR-25
   * - ``top:test_clear_point:test_clear_point_waits_for_fill``
     - The clear point waits for a held fill whose slot's state parity went bad
       (Clear point against fills and refetches)
     - Texel cache clear point, DR-24
   * - ``top:test_counter_limits:test_error_counter_saturates``
     - DESC_ERROR stops at 0xFFFF_FFFF and still sets COUNTER_CHANGED (Limits
       and refetch causes)
     - Control port and registers
   * - ``top:test_counter_limits:test_error_counter_saturates_in_one_step``
     - DATA_SBE takes two events in one cycle one below the limit and stops
     - Control port and registers
   * - ``top:test_counter_limits:test_perf_counters_wrap``
     - Every performance counter wraps, PERF_HITS and PERF_MISSES by four in
       one cycle
     - Control port and registers
   * - ``top:test_counters:test_four_hits_in_one_sub_pass``
     - A pass that looks up four lines raises PERF_MISSES and then PERF_HITS by
       four, against the model
     - Control port and registers
   * - ``top:test_counters:test_two_corrected_words_in_one_entry``
     - Single-bit errors in two words of one FIFO entry raise DATA_SBE by two
       per read
     - Control port and registers, Errors
   * - ``top:test_cover:test_format_filter_mode_sweep``
     - Every format by filter, U address mode and view, each result against the
       model
     - Texel conversion, Filtering, Texel coordinates
   * - ``top:test_cover:test_permission_fault``
     - Permission faults park two warps, one is replayed after the fix and one
       cancelled
     - MMU port, Fault parking and replay
   * - ``top:test_cover:test_tlb_parity``
     - A flipped PPN bit walks again, the quad reads the right data and
       TLB_PARITY counts once
     - Errors
   * - ``top:test_cover:test_request_ram_double_bits``
     - Double-bit errors in the first and last stored beats give two DATA_ERROR
       results and REQ_DBE 2
     - Errors
   * - ``top:test_cover:test_footprint_fifo_full``
     - The footprint FIFO fills behind a head that waits on a slow walk (Cover
       points)
     - Ordering and shared resources
   * - ``top:test_cube:test_cube_faces_nearest``
     - Every face centre, axis ties and directions near every edge, nearest
     - Cube face selection
   * - ``top:test_cube:test_cube_linear_seams``
     - Linear footprints across seams and corners of small faces
     - Cube seams and corners
   * - ``top:test_cube:test_random_cube``
     - Random cube quads against the model
     - Cube face selection, Cube seams and corners
   * - ``top:test_design_cases:test_xlate_fault_outranks_fifo_payload_error``
     - A quad with a lost FIFO payload and a faulting line parks its warp
       instead of returning DATA_ERROR, and REPLAY completes it
     - Errors, Fault parking and replay
   * - ``top:test_dsc_meta:test_tag_bit_flip``
     - A flipped tag bit that names another index in use forces a miss and
       counts DESC_PARITY
     - Descriptor cache metadata
   * - ``top:test_dsc_meta:test_valid_bit_flip``
     - A valid bit set on a stale entry or cleared on a live one under traffic
     - Descriptor cache metadata
   * - ``top:test_dsc_meta:test_pin_count_double_bit``
     - An uncorrectable pin count under traffic counts META_ERROR once and
       clears when idle
     - Descriptor cache metadata
   * - ``top:test_ecc:test_injection_handles``
     - Every RAM model and parity flop that the error tests write is reachable
       and takes a value
     - testbench
   * - ``top:test_ecc:test_data_single_bit``
     - Single-bit errors in every word of a resident line (ECC recovery)
     - Data store errors
   * - ``top:test_ecc:test_data_double_bit_resident``
     - A double-bit error in a resident line, refetch and recovery time (ECC
       recovery)
     - Data store errors, DR-8
   * - ``top:test_ecc:test_data_double_bit_fill``
     - A double-bit error in a new line as it lands, isolated warp within 600
       cycles (ECC recovery)
     - Performance targets, DR-8, DR-18, DR-26
   * - ``top:test_ecc:test_data_double_bit_fill_bc7``
     - The same isolated warp on a BC7 texture, within 600 cycles (ECC
       recovery)
     - Performance targets
   * - ``top:test_ecc:test_data_double_bit_fill_bc6h``
     - The same isolated warp on a BC6H_SF16 texture, within 600 cycles (ECC
       recovery)
     - Performance targets
   * - ``top:test_ecc:test_data_double_bit_busy_tlb``
     - The refetch does not wait for eight outstanding walks (ECC recovery)
     - Data store errors, DR-9
   * - ``top:test_ecc:test_data_double_bit_persistent``
     - An error written again after each refetch ends in DATA_ERROR (ECC
       recovery)
     - Data store errors
   * - ``top:test_ecc_rate:test_data_error_rate``
     - Streaming run at the required error rates (ECC recovery)
     - Performance targets, DR-8, DR-18
   * - ``top:test_ecc_rate:test_anisotropic_recovery``
     - Time added by one and two errors to a 16x anisotropic warp (ECC
       recovery)
     - Performance targets, DR-20
   * - ``top:test_errors:test_index_and_op_errors``
     - Reserved ops and indices beyond DESC_COUNT and SAMP_COUNT, in the
       specified order
     - Errors, Results and status
   * - ``top:test_errors:test_validation_errors``
     - Every descriptor and sampler validation rule, each failing alone
     - Descriptor, Sampler
   * - ``top:test_errors:test_table_bus_errors``
     - SLVERR and DECERR on descriptor and sampler fetches
     - Errors, Memory port
   * - ``top:test_errors:test_line_bus_errors``
     - SLVERR and DECERR on line fills, one LINE_BUS record per failing fill
     - Errors, Fault queue
   * - ``top:test_errors:test_translation_fault_replay``
     - A faulting page parks the warp and REPLAY completes it after the page is
       mapped
     - Fault parking and replay
   * - ``top:test_errors:test_translation_fault_cancel``
     - CANCEL returns the faulted beat and the rest of the warp as XLATE_FAULT
       without records
     - Fault parking and replay
   * - ``top:test_errors:test_translation_fault_no_park_slot``
     - With all 16 park slots taken a faulted beat returns XLATE_FAULT with
       PARKED clear
     - Park slots
   * - ``top:test_errors:test_fault_queue_and_irq``
     - Overflow of the 64-record queue, pops, the interrupt and the counters
     - Fault queue, Control port and registers
   * - ``top:test_errors:test_register_access``
     - Access types, masks, unmapped addresses and reset values
     - Control port and registers
   * - ``top:test_fault_bursts:test_invalidate_with_failing_fills_pending``
     - See Fault corners
     - Texel cache clear point, Fault queue
   * - ``top:test_fault_bursts:test_invalidate_during_refetch``
     - See Fault corners
     - Texel cache clear point, Data store errors
   * - ``top:test_fault_bursts:test_counters_and_irq_under_bursts``
     - See Fault corners
     - Control port and registers
   * - ``top:test_fault_bursts:test_reset_with_records_and_parks``
     - See Fault corners
     - Reset in mid-traffic
   * - ``top:test_fault_bursts:test_fill_records_in_arrival_order``
     - See Fault corners
     - Fault queue
   * - ``top:test_fault_corners:test_queue_full_faults_keep_coming``
     - See Fault corners
     - Fault queue
   * - ``top:test_fault_corners:test_park_slots_full_commands_every_order``
     - See Fault corners
     - Park slots, Fault parking and replay
   * - ``top:test_fault_corners:test_cancel_and_replay_race_results``
     - See Fault corners
     - Fault parking and replay
   * - ``top:test_fault_corners:test_mixed_faults_one_warp``
     - See Fault corners
     - Errors, Fault queue
   * - ``top:test_fault_corners:test_table_faults_and_fixed_descriptor``
     - See Fault corners
     - Errors, Control port and registers
   * - ``top:test_fault_corners:test_bus_and_data_error_one_quad``
     - See Fault corners
     - Errors, Data store errors
   * - ``top:test_first_use:test_registers_first_cycles``
     - Every register reads its reset value from the first cycle after the
       first reset, before any write (First use after reset)
     - Clock and reset, Control port and registers
   * - ``top:test_first_use:test_warp_slots_first_use``
     - Every warp slot and request credit taken once with eight different beats
       before any is used twice (First use after reset)
     - Credits, Clock and reset
   * - ``top:test_first_use:test_line_fills_first_use``
     - 128 line fills outstanding from reset, answered in a random order, with
       the first refetch among them (First use after reset)
     - Memory port, Data store errors
   * - ``top:test_first_use:test_refetch_entry_first_use``
     - The refetch entry on the first line read after reset and on a line
       filled with SLVERR (First use after reset)
     - Data store errors
   * - ``top:test_first_use:test_walks_first_use``
     - The first TLB miss and hit of each page size, eight walks with every walk
       id, and every TLB entry (First use after reset)
     - MMU port
   * - ``top:test_first_use:test_fault_queue_first_use``
     - The fault queue from empty to full, one record dropped, drained in order
       (First use after reset)
     - Fault queue
   * - ``top:test_first_use:test_park_slots_first_use``
     - Commands to park slots never used are ignored, then every slot parks
       once (First use after reset)
     - Park slots, Fault parking and replay
   * - ``top:test_first_use:test_table_caches_first_use``
     - Each invalidate first after reset, every descriptor and sampler entry's
       first lookup, failing prefetches (First use after reset)
     - Control port and registers, Memory port
   * - ``top:test_first_use:test_cache_lines_first_use``
     - 256 new lines over every set of every tag bank, then all of them again
       (First use after reset)
     - Ordering and shared resources, Control port and registers
   * - ``top:test_first_use:test_busy_reset_first_cycle_ports``
     - A result credit and an APB read in the first cycle after a reset in
       mid-traffic, a warp on the first credit (First use after reset)
     - Reset in mid-traffic, Clock and reset
   * - ``top:test_first_use:test_busy_reset_then_warp_slots``
     - The warp slot case after a reset in mid-traffic (First use after reset)
     - Reset in mid-traffic, Credits
   * - ``top:test_first_use:test_busy_reset_then_line_fills``
     - The line fill case after a reset in mid-traffic (First use after reset)
     - Reset in mid-traffic, Memory port
   * - ``top:test_first_use:test_busy_reset_then_refetch_entry``
     - The refetch entry case after a reset in mid-traffic (First use after
       reset)
     - Reset in mid-traffic, Data store errors
   * - ``top:test_first_use:test_busy_reset_then_walks``
     - The walk case after a reset in mid-traffic (First use after reset)
     - Reset in mid-traffic, MMU port
   * - ``top:test_first_use:test_busy_reset_then_fault_queue``
     - The fault queue case after a reset that left the queue full (First use
       after reset)
     - Reset in mid-traffic, Fault queue
   * - ``top:test_first_use:test_busy_reset_then_park_slots``
     - The park slot case after a reset that dropped four parked warps (First
       use after reset)
     - Reset in mid-traffic, Park slots
   * - ``top:test_first_use:test_busy_reset_then_table_caches``
     - The table cache case after a reset in mid-traffic (First use after
       reset)
     - Reset in mid-traffic, Control port and registers
   * - ``top:test_first_use:test_busy_reset_then_cache_lines``
     - The cache line case after a reset in mid-traffic (First use after reset)
     - Reset in mid-traffic, Ordering and shared resources
   * - ``top:test_head_check:test_double_bit_error_bad_tag``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_head_check:test_state_parity_bad_tag``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_head_check:test_bus_error_tag_bad_after_close``
     - See Limits and refetch causes
     - Data store errors, Fault queue
   * - ``top:test_head_check:test_bus_error_tag_bad_during_fill``
     - See Limits and refetch causes
     - Data store errors, Fault queue
   * - ``top:test_head_check:test_refetch_bus_error_bad_tag_ready_line``
     - A refetch of a READY line with a bad tag ends in SLVERR, and its
       LINE_BUS record does not name the VA in the bad tag
     - Data store errors, Fault queue
   * - ``top:test_head_check:test_refetch_bus_error_bad_tag_error_line``
     - The same for an ERROR line after SLVERR, whose fill record names the
       line VA
     - Data store errors, Fault queue
   * - ``top:test_head_check:test_translation_fault_after_bad_tag_bus_error_line``
     - The park record and registers name the faulting line, never a bus-error
       line with a bad tag
     - Park slots, Fault queue
   * - ``top:test_idle_inputs.seed1:test_idle_noise_traffic``,
       ``top:test_idle_inputs.seed2:test_idle_noise_traffic``,
       ``top:test_idle_inputs.seed3:test_idle_noise_traffic``,
       ``top:test_idle_inputs.seed4:test_idle_noise_traffic``
     - Mixed traffic over every format, filter, address mode and view with
       random data on every idle input and masked lane (Idle inputs)
     - Shader request port, Memory port, MMU port, Control port and
       registers, Derivatives
   * - ``top:test_idle_inputs.seed1:test_idle_noise_errors``,
       ``top:test_idle_inputs.seed2:test_idle_noise_errors``,
       ``top:test_idle_inputs.seed3:test_idle_noise_errors``,
       ``top:test_idle_inputs.seed4:test_idle_noise_errors``
     - Descriptor fetch errors, then a translation fault parked and replayed
       over APB, under the same noise (Idle inputs)
     - Fault queue, Fault parking and replay, Errors
   * - ``top:test_memory:test_walks_outstanding``
     - Exactly eight walks outstanding, one per walk id (Limits and refetch
       causes)
     - MMU port
   * - ``top:test_memory:test_walks_and_page_sizes``
     - Scattered 4 KiB and 64 KiB pages, walks out of order and merged per page
     - MMU port, Ordering and shared resources
   * - ``top:test_memory:test_out_of_order_fills``
     - Bursts returned in any order with interleaved beats
     - Memory port
   * - ``top:test_memory:test_invalidate``
     - Rewritten texels, a changed sampler and remapped pages after the three
       invalidates written together
     - Control port and registers, Ordering and shared resources
   * - ``top:test_model_cases:test_stale_slot_address_refetch``
     - A bad state on a reused slot whose walk is out refetches the line's own
       address
     - Rules settled by model checking, DR-14
   * - ``top:test_model_cases:test_cancel_before_park_applied``
     - CANCEL written 0 to 8 cycles after the park shows returns beats 0 to 7
       in order
     - Rules settled by model checking
   * - ``top:test_model_cases:test_invalidate_with_quad_stalled_at_tag``
     - An invalidate completes while a quad waits at TAG with every line locked
     - Texel cache clear point, DR-21
   * - ``top:test_model_cases:test_refetch_pending_at_detect``
     - A double-bit error on a line of back-to-back FIFO entries is refetched
       once
     - Rules settled by model checking
   * - ``top:test_model_cases:test_fifo_payload_error_end_of_quad``
     - A payload error on the last entry of a two-pass quad gives one
       DATA_ERROR
     - Footprint FIFO and side array, DR-16
   * - ``top:test_model_cases:test_kill_mark_bypass``
     - A way killed by bad state parity while looked up back to back never hits
       twice
     - Rules settled by model checking
   * - ``top:test_model_cases:test_stalled_compare_keeps_bypass``
     - A compare stalled on a full FIFO after a kill hits only the new way
     - Rules settled by model checking
   * - ``top:test_model_cases:test_invalidate_with_hit_held_at_tag``
     - An invalidate while a sub-pass waits at TAG holding a hit
     - Texel cache clear point, DR-21
   * - ``top:test_model_cases:test_bad_count_cleared_under_traffic``
     - An uncorrectable count is cleared by an invalidate under traffic
     - Reference counts and miss entries, DR-21
   * - ``top:test_model_cases:test_locked_set_clears_without_invalidate``
     - A set locked by uncorrectable counts clears at the tag stage's own clear
       point
     - Texel cache clear point, DR-21
   * - ``top:test_nearest:test_address_modes``
     - Every pair of address modes on a power-of-two and an odd-sized texture
     - Texel coordinates
   * - ``top:test_nearest:test_one_by_one_level``
     - Texel centres and half-texel edges of 1x1 levels under every mode
     - Texel coordinates
   * - ``top:test_nearest:test_special_coordinates``
     - NaN, infinite, denormal and boundary coordinates under every mode
     - Special values, Texel coordinates
   * - ``top:test_nearest:test_array_layers``
     - Layer rounding and clamping on a 2D array
     - Levels, layers and tiles
   * - ``top:test_nearest:test_ops_and_mips``
     - The four ops with every mip mode over several levels, biases and clamps
     - Shader request port, Level of detail
   * - ``top:test_ordering:test_same_warp_id_across_park``
     - The younger of two warps with one warp id returns nothing before the
       older one's replay
     - Ordering and shared resources, DR-13
   * - ``top:test_ordering:test_fills_outstanding``
     - Exactly 128 line fills outstanding (Limits and refetch causes)
     - Memory port, DR-7
   * - ``top:test_ordering:test_reset_many_fills``
     - A one-cycle reset with 128 fills and a refetch outstanding (Limits and
       refetch causes)
     - Reset in mid-traffic, DR-7
   * - ``top:test_parity:test_state_parity_at_head``
     - A READY line's state parity flips while its quad waits: refetch, OK,
       STATE_PARITY and REFETCH 1
     - Data store errors, DR-11
   * - ``top:test_parity:test_state_parity_fill_in_flight``
     - The state parity of a line whose fill is in flight flips: OK result
     - Data store errors, DR-11
   * - ``top:test_parity:test_state_parity_reused_slot``
     - A reused slot whose walk is pending never returns the old line's data
     - Data store errors, DR-14
   * - ``top:test_parity:test_tag_parity``
     - A tag parity error forces a miss in another way
     - Errors
   * - ``top:test_parity:test_fifo_payload_first_pass``
     - A payload error in a trilinear quad's first pass: one DATA_ERROR,
       FIFO_DBE 1
     - Footprint FIFO and side array, DR-10, DR-16
   * - ``top:test_parity:test_fifo_payload_last_pass``
     - The same in the last pass
     - Footprint FIFO and side array, DR-10, DR-16
   * - ``top:test_parity:test_fifo_side_one_copy``
     - Two flipped bits in one copy of a side-array word are repaired from the
       other
     - Footprint FIFO and side array
   * - ``top:test_parity:test_request_ram_errors``
     - A double-bit error in a stored beat gives DATA_ERROR and a record,
       REQ_DBE 1, and a single-bit error is corrected
     - Errors
   * - ``top:test_parity:test_reference_count_errors``
     - A corrected count, and an uncorrectable one that locks the line,
       META_ERROR 1
     - Reference counts and miss entries, DR-15
   * - ``top:test_parity:test_miss_entry_double_bit``
     - An uncorrectable miss entry drops its fill: DATA_ERROR, a record,
       META_ERROR 1
     - Reference counts and miss entries, DR-15
   * - ``top:test_park:test_park_beats_unsent``
     - Beat 3 faults while beats 4 to 7 are held by the shader, then REPLAY
     - Fault parking and replay, DR-12
   * - ``top:test_park:test_park_paused_shader``
     - Beats with gaps, a fault on beat 3 and one REPLAY
     - Fault parking and replay, DR-12
   * - ``top:test_park:test_park_cancel_beats_arriving``
     - CANCEL before beats 5 to 7 arrive: beats 3 to 7 return XLATE_FAULT, one
       record
     - Fault parking and replay, DR-12
   * - ``top:test_park:test_park_invalidate_pending``
     - Texel cache and TLB invalidates complete while a warp is parked
     - Fault parking and replay, DR-12
   * - ``top:test_park:test_park_all_slots_with_traffic``
     - Sixteen parked warps under traffic, the 17th fault returns XLATE_FAULT
       at once
     - Park slots
   * - ``top:test_park:test_park_trilinear_coarse_fault``
     - A trilinear quad whose coarse level faults parks as a whole
     - Fault parking and replay
   * - ``top:test_perf:test_bilinear_throughput``
     - RGBA8 bilinear rate on one 64x64 texture
     - Performance targets, DR-3
   * - ``top:test_perf:test_bilinear_throughput_16_textures``
     - The same on 16 textures of 16x16, reported against the target
     - Performance targets, DR-4
   * - ``top:test_perf:test_bilinear_throughput_bc7``
     - The one-texture run on a 64x64 BC7 texture of builder blocks
     - Performance targets
   * - ``top:test_perf:test_bilinear_throughput_bc6h``
     - The one-texture run on a 64x64 BC6H_SF16 texture of builder blocks
     - Performance targets
   * - ``top:test_perf:test_miss_latency``
     - Cycles from beat 0 to the AR of its line fill, reported
     - microarchitecture
   * - ``top:test_perf:test_axi_read_utilisation``
     - R channel busy cycles on the trilinear workload
     - Performance targets, DR-5
   * - ``top:test_prefetch:test_rewrite_during_prefetch``
     - A descriptor rewritten and invalidated while its prefetch is in flight
     - Control port and registers, DR-22
   * - ``top:test_prefetch:test_failed_prefetch_records``
     - DECERR on descriptors of parked, cancelled, masked and ordinary beats,
       one record each
     - Fault queue, DR-23
   * - ``top:test_random:test_random_nearest_rgba8``
     - Random nearest RGBA8 warps with pauses, back-pressure and scattered
       pages
     - Texel coordinates, Credits
   * - ``top:test_random:test_random_linear_rgba8``
     - The same with linear filters
     - Filtering
   * - ``top:test_random:test_random_anisotropic``
     - Random anisotropic warps of SAMPLE, SAMPLE_BIAS and SAMPLE_GRAD
     - Probes and passes, DR-17
   * - ``top:test_random:test_random_formats``
     - Random warps over every format
     - Texel conversion
   * - ``top:test_refetch:test_refetch_double_bit``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_refetch:test_refetch_double_bit_bad_recorded_pa``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_refetch:test_refetch_state_parity``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_refetch:test_refetch_bus_error_line_state_parity``
     - See Limits and refetch causes
     - Data store errors, Rules settled by model checking
   * - ``top:test_refetch:test_refetch_faulted_line_state_parity``
     - See Limits and refetch causes
     - Data store errors, Rules settled by model checking
   * - ``top:test_refetch:test_no_refetch_bus_error_line_tag_parity``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_refetch:test_no_refetch_ready_line_tag_parity``
     - See Limits and refetch causes
     - Data store errors
   * - ``top:test_refetch_timing:test_refetch_ar_after_detection``
     - See Refetch timing and two faults in one refetch
     - Data store errors, DR-8, DR-27
   * - ``top:test_refetch_timing:test_refetch_word_lost_state_flip_on_close``
     - See Refetch timing and two faults in one refetch
     - Data store errors
   * - ``top:test_refetch_timing:test_refetch_word_lost_before_pending_state_flip``
     - See Refetch timing and two faults in one refetch
     - Data store errors, DR-28
   * - ``top:test_refetch_timing:test_state_refetch_behind_bus_error_fill``
     - See Refetch timing and two faults in one refetch
     - Data store errors
   * - ``top:test_refetch_timing:test_state_refetch_behind_lost_fill_entry``
     - See Refetch timing and two faults in one refetch
     - Data store errors, Reference counts and miss entries
   * - ``top:test_refetch_timing:test_second_refetch_ahead_of_held_close``
     - See Refetch timing and two faults in one refetch
     - Data store errors, DR-29
   * - ``top:test_refetch_xlate:test_second_refetch_ahead_of_held_xlate_close``
     - See Refetch timing and two faults in one refetch
     - Data store errors, MMU port, DR-29
   * - ``top:test_refetch_beats:test_late_beats_after_lost_word_close``
     - See Refetch timing and two faults in one refetch
     - Data store errors, Reference counts and miss entries, Memory port
   * - ``top:test_reset:test_reset_mid_traffic``
     - Reset with fills and walks outstanding, then traffic from the reset
       state
     - Reset in mid-traffic
   * - ``top:test_reset:test_first_cycle_access``
     - An APB read and a result credit in the first cycle after reset
     - Clock and reset
   * - ``top:test_reset:test_beat_after_first_credit``
     - A request beat in the cycle after the first request credit
     - Clock and reset, Credits
   * - ``top:test_reset:test_minimum_reset_mid_traffic``
     - See Limits and refetch causes
     - Clock and reset, Reset in mid-traffic
   * - ``top:test_reset:test_reset_after_fill_beat/beat=first``,
       ``top:test_reset:test_reset_after_fill_beat/beat=second``
     - See Limits and refetch causes
     - Clock and reset, Reset in mid-traffic
   * - ``top:test_reset_points:test_reset_at_fill_beats``
     - See One-cycle resets at port events
     - Clock and reset, Memory port, Reset in mid-traffic
   * - ``top:test_reset_points:test_reset_at_memory_events``
     - See One-cycle resets at port events
     - Clock and reset, Memory port, Data store errors, Reset in mid-traffic
   * - ``top:test_reset_points:test_reset_at_port_events``
     - See One-cycle resets at port events
     - Clock and reset, MMU port, Credits, Reset in mid-traffic
   * - ``top:test_reset_points:test_reset_at_register_accesses``
     - See One-cycle resets at port events
     - Clock and reset, Control port and registers, Fault parking and replay
   * - ``top:test_reset_points:test_reset_at_access_setup``
     - See One-cycle resets at port events
     - Clock and reset, Control port and registers
   * - ``top:test_reset_points:test_reset_during_reset_credits``
     - See One-cycle resets at port events
     - Clock and reset, Credits
   * - ``top:test_reset_points:test_reset_at_random_edges``
     - See One-cycle resets at port events
     - Clock and reset, Reset in mid-traffic
   * - ``top:test_review:test_border_back_to_back``
     - CLAMP_TO_BORDER quads on samplers of different border colours,
       alternating
     - Filtering, DR-2
   * - ``top:test_review:test_cube_lod_scaled_directions``
     - Cube LOD from face coordinates does not change with scaled directions
     - Level of detail, DR-1
   * - ``top:test_review:test_accuracy_every_probe_count``
     - Every N from 1 to 16 on every format (BC7 with and without sRGB and
       both BC6H formats among them), within the bound of the float64 path
     - Performance targets, DR-6, DR-19
   * - ``top:test_review:test_small_coarse_weight_rgba16f``
     - An RGBA16F coarse texel of weight 2^-24 gives 0x3404
     - Filtering, DR-19
   * - ``top:test_review:test_r32f_cancellation``
     - R32F cancellation at alpha one half gives 0x0408
     - Filtering, DR-19
   * - ``top:test_smoke:test_reset_credits_id``
     - Reset, the 32 request credits and the ID register
     - Clock and reset, Credits
   * - ``top:test_smoke:test_nearest_rgba8_warp``
     - One warp of nearest RGBA8 at level 0
     - Shader request port, Result port
   * - ``top:test_soak:test_soak_mixed``
     - Every op, view and fault at once (Soak runs)
     - all
   * - ``top:test_soak:test_soak_fault_pressure``
     - Slow software, so the fault queue overflows and park slots run out (Soak
       runs)
     - Fault queue, Park slots
   * - ``top:test_soak:test_soak_reset``
     - Reset with everything outstanding, then checked traffic (Soak runs)
     - Reset in mid-traffic
   * - ``top:test_spec_registers:test_reset_values``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_registers:test_access_types``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_registers:test_interrupt_set_mask_clear``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_registers:test_counters_count_and_clear``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_registers:test_ctrl_enable``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_registers:test_invalidates_one_at_a_time``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_registers:test_table_bases_and_counts_at_limits``
     - See Specification checks
     - Control port and registers, Descriptor, Sampler
   * - ``top:test_spec_sampling:test_credits_under_back_pressure``
     - See Specification checks
     - Credits, Result port
   * - ``top:test_spec_sampling:test_request_credit_after_beat_7``
     - See Specification checks
     - Credits
   * - ``top:test_spec_sampling:test_border_colour_every_format``
     - See Specification checks
     - Texel coordinates, Texel conversion
   * - ``top:test_spec_sampling:test_lod_bias_and_clamp_limits``
     - See Specification checks
     - Level of detail
   * - ``top:test_spec_sampling:test_small_and_odd_levels``
     - See Specification checks
     - Levels, layers and tiles, Texel coordinates
   * - ``top:test_spec_sampling:test_largest_textures``
     - See Specification checks
     - Levels, layers and tiles
   * - ``top:test_spec_sampling:test_special_texels``
     - See Specification checks
     - Special values, Texel conversion
   * - ``top:test_spec_sampling:test_64k_page_ignores_low_ppn_bits``
     - See Specification checks
     - MMU port
   * - ``top:test_spec_rules:test_counter_set_and_clear_same_cycle``
     - See Specification checks
     - Control port and registers
   * - ``top:test_spec_rules:test_replay_keeps_age``
     - See Specification checks
     - Fault parking and replay
   * - ``top:test_spec_rules:test_fill_keeps_translation_across_tlb_invalidate``
     - See Specification checks
     - Ordering and shared resources
   * - ``top:test_spec_rules:test_idle_clear_with_table_fetch_outstanding``
     - See Specification checks
     - Control port and registers
   * - ``top:test_update_window:test_invalidate_stalled_quad/kind=okay``,
       ``top:test_update_window:test_invalidate_stalled_quad/kind=slverr``,
       ``top:test_update_window:test_invalidate_stalled_quad/kind=decerr``,
       ``top:test_update_window:test_invalidate_stalled_quad/kind=xlate``
     - See Line state updates at the end of a fill
     - Texel cache clear point
   * - ``top:test_update_window:test_invalidate_hits_on_set/kind=okay``,
       ``top:test_update_window:test_invalidate_hits_on_set/kind=slverr``,
       ``top:test_update_window:test_invalidate_hits_on_set/kind=decerr``,
       ``top:test_update_window:test_invalidate_hits_on_set/kind=xlate``
     - See Line state updates at the end of a fill
     - Texel cache clear point
   * - ``top:test_update_window:test_own_clear_near_last_beat/kind=okay``,
       ``top:test_update_window:test_own_clear_near_last_beat/kind=slverr``,
       ``top:test_update_window:test_own_clear_near_last_beat/kind=decerr``,
       ``top:test_update_window:test_own_clear_near_last_beat/kind=xlate``
     - See Line state updates at the end of a fill
     - Texel cache clear point
   * - ``top:test_update_window:test_reset_near_last_beat/kind=okay``,
       ``top:test_update_window:test_reset_near_last_beat/kind=slverr``,
       ``top:test_update_window:test_reset_near_last_beat/kind=decerr``,
       ``top:test_update_window:test_reset_near_last_beat/kind=xlate``
     - See Line state updates at the end of a fill
     - Reset in mid-traffic, Texel cache clear point
   * - ``top:test_update_window:test_split_pass_invalidate/kind=okay``,
       ``top:test_update_window:test_split_pass_invalidate/kind=slverr``,
       ``top:test_update_window:test_split_pass_invalidate/kind=xlate``
     - See Line state updates at the end of a fill
     - Texel cache clear point
   * - ``top:test_update_window:test_split_pass_own_clear/kind=okay``,
       ``top:test_update_window:test_split_pass_own_clear/kind=slverr``,
       ``top:test_update_window:test_split_pass_own_clear/kind=xlate``
     - See Line state updates at the end of a fill
     - Texel cache clear point
   * - ``top:test_update_window:test_split_pass_locked_first/kind=okay/action=invalidate``,
       ``top:test_update_window:test_split_pass_locked_first/kind=okay/action=own``,
       ``top:test_update_window:test_split_pass_locked_first/kind=slverr/action=invalidate``,
       ``top:test_update_window:test_split_pass_locked_first/kind=slverr/action=own``,
       ``top:test_update_window:test_split_pass_locked_first/kind=xlate/action=invalidate``,
       ``top:test_update_window:test_split_pass_locked_first/kind=xlate/action=own``
     - See Line state updates at the end of a fill
     - Texel cache clear point

.. list-table:: Unit bench ``addr``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:addr:test_one_texel_level``
     - Texel centres and half-texel edges of a 1x1 level under every mode
     - Texel coordinates
   * - ``unit:addr:test_special_coordinates``
     - NaN, infinities, denormals and negative zero under every mode
     - Special values, Texel coordinates
   * - ``unit:addr:test_clamp_border_edges``
     - Edges of non-power-of-two levels under clamp and border
     - Texel coordinates
   * - ``unit:addr:test_levels_and_layers``
     - Level 14, deep arrays and line addresses that wrap at 2^41
     - Levels, layers and tiles
   * - ``unit:addr:test_formats``
     - Tiles and banks of every format
     - Levels, layers and tiles
   * - ``unit:addr:test_anisotropic_trilinear``
     - Probe counts 1 to 16 per lane, blending lanes and lanes that sit out
       passes
     - Probes and passes
   * - ``unit:addr:test_split``
     - Footprints across the seam of odd wrapped levels and lanes far apart
     - Probes and passes
   * - ``unit:addr:test_cube_seams``
     - Footprints across every edge and corner of every face, 1x1 faces
       included
     - Cube seams and corners
   * - ``unit:addr:test_null_quads``
     - Null quads, error quads and quads without an active lane make one null
       pass
     - Results and status
   * - ``unit:addr:test_random``
     - Random textures, samplers and lanes with back-pressure
     - Texel coordinates, Probes and passes
   * - ``unit:addr:test_throughput``
     - Single-pass quads without conflicts at one per clock
     - microarchitecture
   * - ``unit:addr:test_unloaded_data``
     - Five fills of random words on the idle quad input and in every lane
       field that no pass reads leave each sub-pass in the cycle and with the
       bits of the run with zeros, and every run matches the model
     - microarchitecture

.. list-table:: Unit bench ``cache``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:cache:same_line_twice``
     - Two quads on one line make one allocation, one hit and one miss
     - Ordering and shared resources
   * - ``unit:cache:same_set_back_to_back``
     - Back-to-back sub-passes on one set never allocate one line twice
     - Ordering and shared resources
   * - ``unit:cache:locked_set``
     - 17 lines of one set with fills held: 16 ways lock and the next lookup
       stalls until one frees
     - Ordering and shared resources
   * - ``unit:cache:many_misses_reverse_fills``
     - More than 64 fills held and returned in reverse order
     - Memory port
   * - ``unit:cache:random_traffic``
     - Random passes with bus errors and translation faults against the bench's
       line model
     - Ordering and shared resources, Errors
   * - ``unit:cache:hit_throughput``
     - 200 hit sub-passes in at most 212 cycles
     - microarchitecture
   * - ``unit:cache:fifo_full``
     - 600 quads fill the footprint FIFO while the data store is held, then
       drain
     - Footprint FIFO and side array
   * - ``unit:cache:replacement``
     - Replacement over a pool of 700 lines, with every pass reading its own
       line
     - Ordering and shared resources
   * - ``unit:cache:bus_and_xlate_errors``
     - Bus-error and faulted lines give their status, and a later lookup
       allocates again
     - Errors, Ordering and shared resources
   * - ``unit:cache:double_bit_error_refetch``
     - One refetch cures a double-bit error, and an error that survives two
       refetches gives DATA_ERROR with a record
     - Data store errors
   * - ``unit:cache:single_bit_error``
     - A single-bit error is corrected and counts DATA_SBE without a refetch
     - Data store errors
   * - ``unit:cache:fifo_payload_error``
     - Lost payloads on two quads' entries and one side-word copy: DATA_ERROR,
       FIFO_DBE 3, records of address zero
     - Footprint FIFO and side array
   * - ``unit:cache:tag_parity_error``
     - A tag parity error forces one miss and counts TAG_PARITY once
     - Errors
   * - ``unit:cache:state_parity_at_head``
     - A bad state at the head refetches once and counts STATE_PARITY
     - Data store errors, DR-11
   * - ``unit:cache:refcount_errors``
     - A corrected count, and a lost count that pins its line until an
       invalidate
     - Reference counts and miss entries, DR-15
   * - ``unit:cache:invalidate``
     - A line is fetched again after an invalidate
     - Texel cache clear point
   * - ``unit:cache:miss_table_traffic``
     - Random passes through the real miss table with bus errors and faults
     - Ordering and shared resources, Errors
   * - ``unit:cache:miss_table_locked_set``
     - The locked set case with the real miss table
     - Ordering and shared resources
   * - ``unit:cache:miss_table_refetch``
     - The refetch cases of ``unit:cache:double_bit_error_refetch`` with the
       real miss table
     - Data store errors
   * - ``unit:cache:miss_table_state_parity_in_flight``
     - A bad state on a line whose fill is held: one refetch after the fill
     - Data store errors, DR-11
   * - ``unit:cache:random_errors``
     - Random traffic while READY lines take single- and double-bit errors
     - Data store errors
   * - ``unit:cache:miss_table_random_errors``
     - The same with the real miss table
     - Data store errors
   * - ``unit:cache:miss_throughput``
     - 48 one-miss and 24 two-miss sub-passes each taken within 52 cycles
     - microarchitecture
   * - ``unit:cache:tight_miss_table``
     - A modelled miss table of two entries under random traffic
     - Ordering and shared resources
   * - ``unit:cache:corner_texel_shares_bank``
     - A cube corner texel reads no memory and leaves its bank to another texel
     - Cube seams and corners
   * - ``unit:cache:data_flag_errors``
     - A line closed with the data flag gives DATA_ERROR with one record per
       quad, and bus errors and faults decide first
     - Reference counts and miss entries, Errors
   * - ``unit:cache:tag_parity_at_head``
     - A bad tag at the head needs no VA for a READY line, and a refetch from
       the recorded PA counts no TAG_PARITY
     - Data store errors
   * - ``unit:cache:miss_table_entry_lost``
     - A fill entry's slot reference made uncorrectable: DATA_ERROR, one record
       from the data store
     - Reference counts and miss entries, DR-15
   * - ``unit:cache:miss_table_tag_bad_without_address``
     - A faulted line with a bad tag is refetched without translation and gives
       DATA_ERROR with a record of address zero
     - Data store errors
   * - ``unit:cache:miss_table_refetch_lost``
     - See Refetch watch in the cache bench
     - Data store errors
   * - ``unit:cache:invalidate_with_sub_pass_stalled``
     - A sub-pass holding a hit at TAG gives it back through the clear and
       looks up again
     - Texel cache clear point, DR-21
   * - ``unit:cache:clear_waits_for_hidden_pending``
     - The clear point waits for a fill whose slot's state went bad, modelled
       miss table
     - Texel cache clear point, DR-24
   * - ``unit:cache:miss_table_clear_waits_for_hidden_pending``
     - The same with the real miss table's idle flag
     - Texel cache clear point, DR-24
   * - ``unit:cache:locked_set_clears_itself``
     - A set locked by lost counts clears after 1,024 cycles without an
       invalidate
     - Texel cache clear point, DR-21
   * - ``unit:cache:invalidates_under_traffic``
     - Invalidates at random points of random traffic leave no reference behind
     - Texel cache clear point
   * - ``unit:cache:fill_to_read``
     - At most two cycles from a fill's last R beat to the head's read
     - microarchitecture, DR-8
   * - ``unit:cache:read_with_last_fill_write``
     - Reads in the cycle the banks write the last beat take the fill register
     - microarchitecture, DR-26
   * - ``unit:cache:read_with_other_fill_write``
     - Reads of a resident line while its banks write other rows
     - microarchitecture
   * - ``unit:cache:invalidate_with_full_fifo``
     - The clear waits for sub-passes held behind a full FIFO
     - Texel cache clear point, DR-21
   * - ``unit:cache:fifo_payload_error_with_line_errors``
     - A lost payload still returns its line's translation fault or bus error,
       with no FAULT_DATA record
     - Errors
   * - ``unit:cache:refetch_watch_state_flip_at_pending``
     - See Refetch watch in the cache bench
     - Data store errors, DR-25
   * - ``unit:cache:miss_table_refetch_watch_state_flip``
     - See Refetch watch in the cache bench
     - Data store errors, DR-25
   * - ``unit:cache:miss_table_refetch_waits_past_fill``
     - See Refetch watch in the cache bench
     - Data store errors, DR-25
   * - ``unit:cache:tag_parity_bad_state_at_head``
     - A bad state and a bad tag at the head count TAG_PARITY with STATE_PARITY
     - Data store errors
   * - ``unit:cache:bus_line_bad_tag_names_no_address``
     - A bus-error line with a bad tag gives BUS_ERROR, no fault address and no
       record from the data store
     - Data store errors, Fault queue
   * - ``unit:cache:fifo_payload_error_faulted_line_bad_tag``
     - A lost payload on a faulted line with a bad tag gives DATA_ERROR with a
       record of address zero
     - Errors
   * - ``unit:cache:miss_table_refetch_lost_state_flip``
     - See Refetch watch in the cache bench
     - Data store errors, DR-28
   * - ``unit:cache:miss_table_refetch_waits_past_fill_data_error``
     - See Refetch watch in the cache bench
     - Data store errors, DR-28
   * - ``unit:cache:refetch_waits_past_fill_data_error_late_pending``
     - See Refetch watch in the cache bench
     - Data store errors, DR-28
   * - ``unit:cache:one_cycle_reset``
     - After a one-cycle reset, 80 random quads through the real miss table
       with a bus-error line and a faulting page match the bench's line model
       and leave no reference
     - Clock and reset
   * - ``unit:cache:one_cycle_reset_on_fill_beat``
     - One-cycle resets at an edge with a fill beat of either half on the data
       store's fill port, then 40 random quads through the real miss table
       match the bench's line model and leave no reference
     - Clock and reset

.. list-table:: Unit bench ``ctrl``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:ctrl:credits_after_reset``
     - 32 request credits on consecutive cycles, the first by the fourth cycle
       after reset
     - Credits
   * - ``unit:ctrl:warp_in_and_out``
     - Payload, tags, the empty-mask null quad, idle and the returned credit of
       one warp
     - Shader request port
   * - ``unit:ctrl:oldest_first``
     - Waiting warps issue in acceptance order at one quad per clock
     - Ordering and shared resources
   * - ``unit:ctrl:same_warp_id_waits``
     - A younger warp with the same warp id waits for the older one's beat 7
     - Ordering and shared resources, DR-13
   * - ``unit:ctrl:hold_and_replay``
     - A held warp stops and REPLAY issues it again from the held beat
     - Fault parking and replay
   * - ``unit:ctrl:hold_before_arrival``
     - Beats that arrive while the warp is held wait for REPLAY
     - Fault parking and replay, DR-12
   * - ``unit:ctrl:cancel_issues_null``
     - CANCEL issues the rest of the warp as null XLATE_FAULT quads
     - Fault parking and replay
   * - ``unit:ctrl:cancel_before_arrival``
     - CANCEL of a warp whose last beats have not arrived issues each of them
       only after it arrives, with its own warp id and lane mask
     - Fault parking and replay
   * - ``unit:ctrl:invalidate_stops_issue``
     - A descriptor invalidate holds issue and a texel invalidate does not
     - Control port and registers
   * - ``unit:ctrl:request_ram_double_error``
     - A double-bit error in a stored beat gives a DATA_ERROR null quad and a
       record
     - Errors
   * - ``unit:ctrl:random_traffic``
     - Random warps with reused warp ids under credits and back-pressure
     - Ordering and shared resources, Credits
   * - ``unit:ctrl:sustained_rate``
     - Back-to-back warps issue at one quad per clock
     - microarchitecture
   * - ``unit:ctrl:reset_mid_traffic``
     - A reset with warps in flight drops them and advertises 32 credits again
     - Reset in mid-traffic
   * - ``unit:ctrl:prefetch_hints``
     - One hint per accepted beat with an active lane, none for empty beats or
       cancelled warps
     - microarchitecture, DR-23
   * - ``unit:ctrl:request_ram_errors_wait_for_records``
     - Three beats with double-bit errors while the fault port is held off each
       keep their record
     - Fault queue
   * - ``unit:ctrl:reset_values``
     - Every mapped register reads its reset value
     - Control port and registers
   * - ``unit:ctrl:read_write_fields``
     - RW fields keep exactly their bits and drive the configuration
     - Control port and registers
   * - ``unit:ctrl:unmapped_addresses``
     - Unmapped addresses answer PSLVERR, read zero and ignore writes
     - Control port and registers
   * - ``unit:ctrl:invalidates``
     - Each invalidate's wait and its busy bit
     - Control port and registers
   * - ``unit:ctrl:fault_queue_view``
     - Head record fields, queue status, pop, clear-overflow and the queue
       interrupt
     - Fault queue
   * - ``unit:ctrl:park_view_and_commands``
     - PARK_VALID, every PARK_INFO word and PARK_CMD
     - Park slots
   * - ``unit:ctrl:error_counters``
     - Error counters count, clear on write, saturate and set COUNTER_CHANGED
       when enabled
     - Control port and registers
   * - ``unit:ctrl:perf_counters``
     - PERF_CYCLES counts every cycle, the others count, wrap and clear on
       write
     - Control port and registers
   * - ``unit:ctrl:counters_add_events_of_one_cycle``
     - Events of one counter from several units in one cycle add up
     - Control port and registers
   * - ``unit:ctrl:counter_clear_meets_event``
     - A counter cleared in the cycle of its events reads their number
     - Control port and registers
   * - ``unit:ctrl:access_across_one_cycle_reset``
     - A read set up at a one-cycle reset waits one cycle for PREADY, reads
       the reset value of CTRL, and later accesses read and write normally
     - Clock and reset, Control port and registers
   * - ``unit:ctrl:inv_busy_per_bit``
     - Each INVALIDATE bit alone sets STATUS.INV_BUSY
     - Control port and registers
   * - ``unit:ctrl:results_wait_for_credits``
     - No result without a credit, none lost, data cleared by mask and status
     - Result port, Credits
   * - ``unit:ctrl:fault_parks_warp``
     - A faulted beat parks its warp, later beats drop and REPLAY waits for
       idle
     - Fault parking and replay
   * - ``unit:ctrl:no_free_park_slot``
     - With 16 slots taken a faulted beat is sent as XLATE_FAULT with an
       unparked record
     - Park slots
   * - ``unit:ctrl:queue_order_and_overflow``
     - Records of every source kept in arrival order up to 64, then dropped
       with overflow
     - Fault queue

.. list-table:: Unit bench ``dsc``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:dsc:hits_and_fills``
     - Few indices, mostly hits after the first fetch
     - Ordering and shared resources
   * - ``unit:dsc:invalidate``
     - An invalidate makes every entry fetch again
     - Control port and registers
   * - ``unit:dsc:replacement_under_pins``
     - More indices than entries with many entries pinned
     - Ordering and shared resources
   * - ``unit:dsc:parity_refetch``
     - Flipped stored bits refetch and return the right state, DESC_PARITY
     - Errors
   * - ``unit:dsc:border_faults``
     - Border parity reports from the filter drop the sampler entry and make
       DATA records
     - Errors
   * - ``unit:dsc:overlapped_fetches``
     - Many fetches in flight return out of order, quads see their own entries
       in order
     - Ordering and shared resources
   * - ``unit:dsc:lookahead_errors``
     - Failed fetches started by hints are reported with the quad that uses
       them
     - Fault queue
   * - ``unit:dsc:invalidate_during_fetches``
     - An invalidate waits for fetches in flight and drops their data
     - Control port and registers
   * - ``unit:dsc:prefetch_ahead``
     - 16 fetches of each kind in flight, failed prefetches make no record
     - microarchitecture, DR-23
   * - ``unit:dsc:prefetch_masked_and_failed``
     - Stray and failing hints make no record and no entry
     - Fault queue, DR-23
   * - ``unit:dsc:rewrite_during_prefetch``
     - Tables rewritten and invalidated under prefetches, later quads see the
       new tables
     - Control port and registers, DR-22
   * - ``unit:dsc:tag_parity``
     - Tag, valid and parity flips never hit and count DESC_PARITY once each
     - Descriptor cache metadata
   * - ``unit:dsc:pin_errors``
     - Single pin-count errors repaired, double ones count META_ERROR once and
       keep the entry
     - Descriptor cache metadata
   * - ``unit:dsc:many_metadata_errors_in_one_cycle``
     - 70 tag errors and 40 pin-count errors of one cycle are all counted
     - Descriptor cache metadata, Control port and registers
   * - ``unit:dsc:block_enable_sequence``
     - Bases and counts zero after reset with hints arriving: no fetch and no
       event until both counts are written, then every result right from
       payload RAM words, level sums and pin counts not loaded before
     - Control port and registers

.. list-table:: Unit bench ``filter``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:filter:nearest_formats``
     - Nearest single-probe quads over every uncompressed format
     - Texel conversion
   * - ``unit:filter:bilinear_border``
     - Bilinear quads with border texels and zero weights under stalls
     - Filtering, Texel coordinates
   * - ``unit:filter:trilinear_anisotropic``
     - Blended levels and up to 16 probes per lane
     - Filtering, Probes and passes
   * - ``unit:filter:special_values``
     - Infinities, NaNs and denormals in FP16 and FP32 texels
     - Special values
   * - ``unit:filter:status_and_null``
     - Null quads and error statuses mixed with good quads
     - Results and status
   * - ``unit:filter:cube_corners``
     - Linear footprints with one texel off both edges of a cube face
     - Cube seams and corners
   * - ``unit:filter:border_parity``
     - Flipped bits in the border copy give DATA_ERROR
     - Errors
   * - ``unit:filter:unwritten_border_entries``
     - Border colours written only for even sampler entries after reset. Null,
       error, nearest and bilinear quads on every entry, with border texels
       only on written ones, match the model, and no unwritten border word is
       read
     - Clock and reset
   * - ``unit:filter:one_cycle_reset``
     - After a one-cycle reset, nearest, bilinear, null and error quads under
       stalls match the model
     - Clock and reset
   * - ``unit:filter:review_rounded_weights``
     - An FP16 texel of weight 2^-24 beside 0.25 and R32F cancellation
     - Filtering, DR-19
   * - ``unit:filter:pass_per_clock``
     - Single-pass quads leave one per clock
     - microarchitecture

.. list-table:: Unit bench ``lod``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:lod:test_magnification_and_minification``
     - Lambda on both sides of the magnification boundary
     - Level of detail
   * - ``unit:lod:test_specification_example``
     - The worked example of the level of detail section
     - Level of detail
   * - ``unit:lod:test_special_values``
     - Zero, denormal, NaN and infinite gradients, coordinates and LOD values
     - Special values, Level of detail
   * - ``unit:lod:test_bias_and_clamp_extremes``
     - Bias and clamp at their extremes
     - Level of detail
   * - ``unit:lod:test_mip_modes_and_last_level``
     - Every mip mode and the last level
     - Level of detail
   * - ``unit:lod:test_probe_counts``
     - Every ratio N from 1 to 16 under every maximum anisotropy, along both
       axes
     - Probes and passes
   * - ``unit:lod:test_lane_mask_and_status``
     - Inactive lanes and error statuses pass through
     - Results and status
   * - ``unit:lod:test_array_layers``
     - Layer selection of 2D arrays
     - Levels, layers and tiles
   * - ``unit:lod:test_quad_differences``
     - FP32 coarse differences: cancellation, alignment, rounding, overflow
     - Derivatives, Floating-point conventions
   * - ``unit:lod:test_cube_faces``
     - Every face, axis ties, scaled directions and derivatives across faces
     - Cube face selection, DR-17
   * - ``unit:lod:test_cube_special_values``
     - Special values in cube directions
     - Cube face selection, Special values
   * - ``unit:lod:test_cube_random``
     - Random cube quads against the model
     - Cube face selection
   * - ``unit:lod:test_cube_accuracy``
     - Face coordinates and lambda against float64
     - Cube face selection, Level of detail
   * - ``unit:lod:test_random_with_backpressure``
     - Random quads with output back-pressure
     - Level of detail
   * - ``unit:lod:test_random_full_rate``
     - One quad per clock in and out
     - microarchitecture
   * - ``unit:lod:test_cube_zero_derivatives``
     - Lanes along one ray or a denormal apart give zero face derivatives
     - Derivatives, Cube face selection

.. list-table:: Unit bench ``miss``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:miss:random_start``
     - From random start values, a refetch and fills taken in the first cycle
       after reset end as on a used table. After a reset with a refetch waiting
       for its beats, the word it leaves does nothing before the next refetch,
       also with an uncorrectable error, and no recorded address outlives the
       reset
     - Clock and reset, Reset in mid-traffic
   * - ``unit:miss:refetch_reset_in_flight``
     - A reset in each of six refetch states, then a refetch of another slot
       and a fill of the refetched slot in the first cycle after it end as on a
       fresh table, the refetch translating from the new page tables
     - Reset in mid-traffic
   * - ``unit:miss:one_cycle_reset_handshakes``
     - A reset sampled at one edge, in turn at an edge with an R beat, an AR,
       an allocation, a refetch request, a translation request or answer, a
       line update, a burst's last data store write or a held record. Requests
       from the first cycle after it end as on a fresh table
     - Clock and reset, Reset in mid-traffic
   * - ``unit:miss:fills``
     - Fills translate, issue one two-beat AR each and end READY
     - Memory port
   * - ``unit:miss:full_table``
     - 128 fills in flight and allocation waits for a free entry
     - Memory port, DR-7
   * - ``unit:miss:fill_rate``
     - One AR per clock with quick translations and memory
     - microarchitecture
   * - ``unit:miss:translation_faults``
     - A translation fault ends the line in ERROR with the flag, without an AR
       or a record
     - Errors
   * - ``unit:miss:bus_errors``
     - SLVERR or DECERR on either beat: line ERROR, a LINE_BUS record and a
       count
     - Errors, Fault queue
   * - ``unit:miss:descriptor_client``
     - Descriptor fetches share the AR channel and get their beats back by ID
     - Memory port
   * - ``unit:miss:refetches``
     - A refetch marks PENDING, reads the recorded address with ARID 0x80 and
       rewrites the line
     - Data store errors
   * - ``unit:miss:refetch_translates``
     - A slot without a recorded address translates first
     - Data store errors, DR-14
   * - ``unit:miss:refetch_waits_for_fill``
     - A refetch waits for the fill that owns its slot before PENDING
     - Data store errors, DR-14
   * - ``unit:miss:refetch_under_updates``
     - The refetch AR leaves as on a quiet table while bursts complete every
       cycle
     - Data store errors, DR-27
   * - ``unit:miss:ar_priority``
     - Refetch first, then the descriptor fetch, then fills
     - Ordering and shared resources
   * - ``unit:miss:entry_word_errors``
     - Single-bit entry errors corrected, double-bit ones end the line in ERROR
     - Reference counts and miss entries
   * - ``unit:miss:refetch_errors``
     - A refetch that faults or gets a bus error ends its line in ERROR
     - Data store errors
   * - ``unit:miss:stress``
     - Back-pressure, faults, bus errors, refetches and descriptor fetches at
       once
     - Memory port, Errors
   * - ``unit:miss:refetch_entry_errors``
     - Refetch entry errors corrected, translated again or dropped with the
       data flag
     - Reference counts and miss entries
   * - ``unit:miss:refetch_bad_va``
     - A refetch with a VA from a bad tag uses the recorded address or closes
       with the data flag
     - Data store errors
   * - ``unit:miss:refetch_lost_before_pending``
     - A refetch whose word is lost while a fill owns the slot closes it with
       the data flag after the fill
     - Data store errors, DR-28
   * - ``unit:miss:refetch_lost_before_translation``
     - A refetch whose word is lost after its PENDING and before it translates
       sends no translation and closes the line with the data flag, and the
       next refetch takes only its own answer
     - Data store errors, Reference counts and miss entries
   * - ``unit:miss:refetch_close_held``
     - A refetch that loses its word after its PENDING has its ERROR held
       behind completed bursts, and a second refetch of the line is taken only
       as that ERROR leaves (PENDING, ERROR, PENDING, READY, META_ERROR 1,
       REFETCH 2)
     - Data store errors, DR-29
   * - ``unit:miss:refetch_fault_close_held``
     - The same with a first refetch that translates and faults, whose ERROR
       with the translation flag is held (PENDING, ERROR, PENDING, ERROR,
       REFETCH 2, no META_ERROR)
     - Data store errors, MMU port, DR-29
   * - ``unit:miss:meta_errors_together``
     - Two uncorrectable words in one cycle count META_ERROR twice
     - Control port and registers, Reference counts and miss entries
   * - ``unit:miss:spare_entries``
     - The spare flag says that at least two fill entries are free
     - microarchitecture
   * - ``unit:miss:miss_latency``
     - A fill's AR within 6 cycles of its allocation with a TLB hit
     - microarchitecture
   * - ``unit:miss:close_starvation``
     - Faulting entries cannot hold off an older entry's close
     - microarchitecture
   * - ``unit:miss:bus_close_order``
     - LINE_BUS records leave in the order of their bursts' last beats
     - Fault queue
   * - ``unit:miss:idle_flag``
     - The idle flag falls after an allocation and rises after the line's last
       update and record
     - Texel cache clear point, DR-24

.. list-table:: Unit bench ``utlb``
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``unit:utlb:random_start``
     - From random start values, lookups from the first cycle after reset walk
       and answer as later ones do. After a reset with entries filled and two
       walks out, every page walks again once and answers from the page tables
       as they are after the reset
     - Clock and reset, Reset in mid-traffic
   * - ``unit:utlb:hits_and_page_sizes``
     - A miss walks once and later lookups hit, 4 KiB and 64 KiB pages
     - MMU port
   * - ``unit:utlb:hit_rate``
     - Back-to-back hits at one per clock
     - microarchitecture
   * - ``unit:utlb:merged_walks``
     - Misses to one page wait on its walk and issue none of their own
     - Ordering and shared resources
   * - ``unit:utlb:eight_walks``
     - At most eight pages walk at once, the ninth stalls
     - MMU port
   * - ``unit:utlb:faults``
     - A faulting walk answers every waiter with a fault and stores nothing
     - MMU port, Errors
   * - ``unit:utlb:invalidate``
     - The invalidate waits for outstanding walks, then clears every entry
     - Control port and registers
   * - ``unit:utlb:parity_error``
     - A matching entry with bad parity is dropped, counted and walked again
     - Errors
   * - ``unit:utlb:random_traffic``
     - Random lookups over mixed page sizes with out-of-order walks
     - MMU port

.. list-table:: Gate-level test
   :header-rows: 1
   :widths: 40 38 22

   * - Test
     - Checks
     - Covers
   * - ``gate:test_gate_bilinear:test_bilinear_rgba8_misses``
     - Three warps of RGBA8 bilinear on a cold cache against the model, on the
       whole-block netlist
     - Shader request port, Result port
   * - ``gate:test_gate_utlb:<case>`` (seven cases of ``test_utlb``)
     - The micro-TLB bench against its MMU model on the unit's netlist, with
       the X watch
     - MMU port
   * - ``gate:test_gate_dsc:hits_and_fills``, ``invalidate``,
       ``overlapped_fetches``, ``hits_and_fills_idle_x``, ``invalidate_idle_x``
     - The descriptor cache bench on the unit's netlist. The ``_idle_x`` cases
       drive X on every data input while its valid is low, as the block does
     - Memory port, Descriptor, Sampler
   * - ``gate:test_gate_addr:test_null_quads``, ``test_anisotropic_trilinear``,
       ``test_split``, ``test_throughput``, ``test_null_quads_idle_x``,
       ``test_split_idle_x``
     - The addressing unit bench against its model on the unit's netlist, the
       ``_idle_x`` cases with X on the quad input while no quad is valid
     - Probes and passes, Levels, layers and tiles
