=========
Test plan
=========

The TMU is checked at two levels. Unit benches under ``dv/unit`` drive the
hardest units on their own (addressing, LOD, filter, texel cache, miss table,
micro-TLB, descriptor cache, control). The top-level testbench under ``dv/tb``
drives the whole block through its five ports and checks every result beat
against the transaction-level model in ``dv/tb/model``, which is written from
the interface specification. This document describes the top-level
environment, the cover points we collect and how line and branch coverage of
the RTL is measured.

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
     - format (10) by filter mode (nearest, linear, trilinear) by address
       mode of U (4) by view (2D, 2D array), and format by filter mode on a
       cube, where address modes do not apply, 270 bins
     - checked results with status OK and a lane set, with the descriptor and
       sampler the model read for them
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
   * - ``test_reset``
     - ``reset``, ``credits``
   * - ``test_update_window``
     - ``invalidate``, ``reset``, ``inject`` (bus errors and walk faults),
       ``resource/locked_set``
   * - ``test_clear_point``
     - ``invalidate``, ``inject`` (data-store and state errors),
       ``resource/locked_set``, ``resource/fills_128``
   * - ``test_refetch_timing``, ``test_refetch_xlate``
     - ``inject`` (data-store, state and miss entry errors, walk faults),
       ``counter``, ``resource/fills_128``
   * - ``test_cover``
     - every ``sample`` bin in one sweep, ``inject/xlate_permission``,
       ``inject/tlb_parity``, ``counter/tlb_parity``, ``counter/req_dbe``,
       ``resource/footprint_fifo_full``
   * - ``test_soak``
     - every group at once, for the interactions between them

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
``test_soak_reset`` resets the block with fills, walks, parked warps and
records outstanding, and then runs more checked traffic. Seeds come from the
run's seed, and every test prints one ``METRIC`` line with its warps, results
and fault records.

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
when a figure is below 90%, when the data is missing, or when a line of it
does not parse.

Files left out of the figures are listed in ``dv/coverage/exclusions.txt``,
each with its reason. The assertion checkers are left out because they are
not part of the design.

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
     - ``test_fault_corners:test_queue_full_faults_keep_coming``
   * - all 16 park slots taken and a 17th fault, then CANCEL, CANCEL followed
       by REPLAY, codes 0 and 3, a command to an empty slot, REPLAY into the
       same fault (the warp parks again), REPLAY followed by CANCEL and REPLAY
       of the rest in reverse slot order
     - ``test_fault_corners:test_park_slots_full_commands_every_order``
   * - CANCEL written as soon as a park shows, with the later beats still in
       flight, and REPLAY written at once into a fault still present
     - ``test_fault_corners:test_cancel_and_replay_race_results``
   * - an index error, a reserved op, a quad with a bus error and a
       double-bit error on two of its lines, and a quad with a translation
       fault and a bus error on two of its lines, in one warp
     - ``test_fault_corners:test_mixed_faults_one_warp``
   * - a failing fill on one line of a quad and a double-bit error that
       outlives both refetches on another (the quad must return BUS_ERROR)
     - ``test_fault_corners:test_bus_and_data_error_one_quad``
   * - descriptor and sampler faults on one beat in every pair, then a
       descriptor fixed and the descriptor cache invalidated while a warp is
       parked on it
     - ``test_fault_corners:test_table_faults_and_fixed_descriptor``
   * - a texel cache invalidate while fills that end in SLVERR and DECERR are
       PENDING
     - ``test_fault_bursts:test_invalidate_with_failing_fills_pending``
   * - a texel cache invalidate while the refetch after a double-bit error is
       in flight, once ending OKAY and once in SLVERR
     - ``test_fault_bursts:test_invalidate_during_refetch``
   * - counters and the interrupt under a burst of mixed faults, with a
       counter cleared during the burst
     - ``test_fault_bursts:test_counters_and_irq_under_bursts``
   * - reset with a full, overflowed queue, four parked warps and a failing
       fill outstanding, then clean traffic and a new park
     - ``test_fault_bursts:test_reset_with_records_and_parks``
   * - eight failing fills whose last beats interleave on the R channel, so
       their records must enter the queue in the order those beats arrived
     - ``test_fault_bursts:test_fill_records_in_arrival_order``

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
   * - ``test_invalidate_stalled_quad``
     - INVALIDATE.TEXEL_CACHE written at the offset. The quad that allocated
       the line also reads a new line of a set whose 16 resident ways have
       uncorrectable counts, so it waits at the tag stage with its allocation
       made, and the clear point follows the state update by a few cycles.
       The two lines use different data banks, so the pass is one sub-pass.
   * - ``test_invalidate_hits_on_set``
     - The same write, while the quad that allocated the line waits in the
       footprint FIFO and three warps hit six resident lines of the line's
       set and allocate four new ones around the last beat.
   * - ``test_own_clear_near_last_beat``
     - The tag stage's own clear point, with the quad of the first test
       waiting. The offset runs from the cycle in which the tag stage's lock
       wait count (read through its hierarchy name) reaches 1,024 to the last
       beat.
   * - ``test_reset_near_last_beat``
     - Reset asserted at the offset, with the traffic of the second test.
   * - ``test_split_pass_invalidate``
     - INVALIDATE.TEXEL_CACHE written at the offset. One quad allocates the
       line, and the next quad's two pairs of lanes sit at the same place in
       the line and in a new line of the locked set, so its pass is split in
       two sub-passes. Either order of the sub-passes is accepted, as the
       specification allows. The quad that allocated the line takes the
       fill's outcome, and the split quad takes it too or returns OK. Run for
       OKAY, SLVERR and a translation fault only.
   * - ``test_split_pass_own_clear``
     - The tag stage's own clear point, timed as in the third test, with the
       quads of the previous test.
   * - ``test_split_pass_locked_first``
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
   * - ``test_refetch_watch_ends_on_close``
     - Line D is resident with a double-bit error in every word. 128 new
       lines, 16 ahead of D's quads in the footprint FIFO and 112 behind, are
       allocated with their fills held. The L2 model then sends every first
       beat and after that the last beats on 128 consecutive cycles in FIFO
       order, so the refetch's PENDING waits behind READY updates. D's state
       parity is flipped in the cycle in which PENDING lands. The refetch's
       own closing update must end the head's wait. Every result must match
       the model, DATA_DBE and REFETCH must read 1 and every other error
       counter 0, and the one refetch AR must go to D's recorded PA.
   * - ``test_clear_point_waits_for_fill``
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
   * - ``test_refetch_ar_after_detection``
     - First the traffic of ``test_refetch_watch_ends_on_close`` without the
       state flip. D's double-bit error is found while the last beats of the
       112 fills behind it arrive, and fills close in every cycle from the
       detection to the refetch AR. Then, with nothing else in flight, one
       quad reads a fresh resident line E with a double-bit error in every
       word. In both cases the probe must show one detection, the refetch AR
       must be taken exactly the specification's refetch latency after it and
       go to the line's recorded PA, the line's quads must return the model's
       data, DATA_DBE and REFETCH must read 1 and every other counter 0. It
       runs in about 3 s.
   * - ``test_refetch_word_lost_state_flip_on_close``
     - Each round reads a fresh resident line D, which has a double-bit error
       in every word, with one quad. Once the refetch AR is taken, two bits of
       the refetch entry's word are flipped, so the entry drops the beats and
       closes D with ERROR and the data flag. D's state parity is flipped at
       an offset of -3 to 8 cycles from the cycle in which the tag stage first
       shows that close. The quad returns the model's data after a second
       refetch (DATA_DBE 1, STATE_PARITY 1, REFETCH 2, META_ERROR 1, two
       refetch ARs), or DATA_ERROR with a FAULT_DATA record naming D
       (DATA_DBE 1, REFETCH 1, META_ERROR 1, one refetch AR).
   * - ``test_refetch_word_lost_before_pending_state_flip``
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
   * - ``test_state_refetch_behind_bus_error_fill``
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
   * - ``test_state_refetch_behind_lost_fill_entry``
     - The same with the fill entry's slot reference made uncorrectable
       before its beats, so the fill closes the line with the data flag.
       META_ERROR takes the place of BUS_ERROR, and a DATA_ERROR quad has a
       FAULT_DATA record naming the line.
   * - ``test_second_refetch_ahead_of_held_close``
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
   * - ``test_second_refetch_ahead_of_held_xlate_close``
       (in ``test_refetch_xlate``)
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

A round that hangs fails the test by the watchdog, and the rounds after it
do not run. Each round clears the texel cache at its end, so that a line left
with a bad state meets no later round.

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
