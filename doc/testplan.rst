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
       SLVERR or DECERR ranges, over a cocotbext-axi memory
   * - ``MmuResponder``
     - walk responder with 4 KiB and 64 KiB pages and fault codes
   * - ``ApbAgent``
     - cocotbext-apb master for the registers and a monitor of every APB
       transfer
   * - ``ScoreboardComponent``
     - predicts each result from the model when it arrives and compares
       status and data, then publishes the checked beat
   * - ``CoverageCollector``
     - counts the cover points below from the analysis ports

Traffic is sent as sequences on the shader sequencer. ``WarpSequence`` sends
given warps (``send_warp``), and ``QuadSequence`` packs a list of quads into
warps of eight beats (``send_quads`` and ``run_quads``).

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

The APB monitor publishes an access on the clock edge after the master has
returned its data. A test that ends with a register read must therefore let
the clock run for a cycle or two before it ends, or the read is not counted.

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
     - ``invalidate``, ``resource/fills_128``, ``credits``
   * - ``test_reset``
     - ``reset``, ``credits``
   * - ``test_cover``
     - every ``sample`` bin in one sweep, ``inject/xlate_permission``,
       ``inject/tlb_parity``, ``counter/tlb_parity``, ``counter/req_dbe``,
       ``resource/footprint_fifo_full``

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
