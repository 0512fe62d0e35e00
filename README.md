# Abbeyleix-TMU

Abbeyleix-TMU is a texture mapping unit for one GPU shader cluster. The shader
sends each warp as eight quad beats with FP32 coordinates, and the block
returns one beat of four FP16 RGBA lanes per request beat, in order per warp.
Every quad goes down one in-order pipeline that turns coordinates into texel
footprints, looks them up in a 32 KiB ECC-protected texel cache that is
decoupled from its data store, and filters the texels with exact fixed-point
sums. The block runs on one clock (320 MHz target) with one synchronous
active-low reset.

```
 request ─► FE ─► DSC ─► CUBE ─► LOD ─► ADDR ─► TAG ═► footprint FIFO ═► DATA ─► DEC ─► FLT ─► RET ─► result
 credits    ▲ │    ▲ │                           │ miss                   ▲ fill                 │   credits
            │ └────┘ │ descriptor fetch          ▼                        │                      │ fault
            │prefetch└───────────────────────► MISS ─► AXI AR ... AXI R ────┘                      ▼
            │                                  │ translate                                     FAULT
            │                                UTLB ◄─► MMU port                                   │
            └────────────────────────────── replay and cancel ◄──────────────────────────────────┘
                             REGS (APB, irq) controls and observes every unit
```

The ports, registers, memory layouts and every arithmetic step are specified in
`doc/interface.rst`. `doc/microarchitecture.rst` explains the units,
`doc/design_review.rst` keeps the review of the plan and of later changes,
`doc/testplan.rst` describes the testbench and its cover points,
`formal/README.rst` the proofs, `syn/README.rst` the synthesis and layout
set-up with their results, `dv/gatesim/README.rst` the gate-level simulation,
and `model/` holds the Murphi models of the cache line life cycle. Software
sees the block through `include/abt_tmu_regs.h`.

## Features

The features below run in the top-level tests against the reference model.

- Ops SAMPLE, SAMPLE_BIAS, SAMPLE_LOD and SAMPLE_GRAD on 2D, 2D array and cube views.
- Wrap, mirror, clamp to edge and clamp to border per axis, including 1x1 levels.
- LOD from quad derivatives or gradients, bias and clamp, 15 levels, nearest and linear mip filtering.
- Anisotropic filtering with 1 to 16 probes at the Vulkan probe positions.
- Cube face selection with seamless edges and corner averaging.
- Formats RGBA8, RGBA8 sRGB, RGB10A2, RG16F, RGBA16F, R32F and BC1 to BC5, and since release 1.0 BC6H (unsigned and signed) and BC7 (with sRGB), decoded in every texel unit at 16 texels per clock.
- An exact filter: every texel is multiplied by its unrounded 25-bit weight, the products of a quad are summed in an 81-bit accumulator, and the result is divided once by a table constant and rounded once to FP16.
- 64-entry descriptor and sampler caches with validation, prefetch from the front end, 16 fetches of each kind in flight, parity on payloads, tags and valid bits, and SECDED pin counts.
- 32 KiB texel cache as 4 tag banks of 4 sets by 16 ways, reference-counted lines, a 512-entry footprint FIFO, and a texel cache invalidate that finds its own clear point in the tag stage.
- 128 line fills in flight plus a refetch entry, out-of-order and interleaved AXI returns.
- 32-entry micro-TLB for 4 KiB and 64 KiB pages with 8 walks and walk merging.
- SECDED on the data store, request RAM, footprint FIFO, reference counts, pin counts and miss entries, parity on tags, line states, TLB entries and descriptor-cache tags, with refetch after a double-bit data error.
- A 64-entry fault queue, 16 park slots, and REPLAY and CANCEL by software.
- APB registers with error and performance counters that count every event, and an interrupt.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys with Yices, and Python 3.11 with the packages in
`dv/requirements.txt` (cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb and
NumPy). The top-level testbench is built from pyuvm classes (`doc/testplan.rst`).

| Command | What it does |
|---|---|
| `make lint` | Verible format check, then Verilator `-Wall` and slang on the design, with and without the checkers |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit bench and top-level test, one PASS or FAIL line per case, then the count of unexpected failures and the line `N passed, N failed` |
| `make coverage` | the same suite built with line coverage, then the line, branch and cover point report; fails on a figure below 90%, a cover point with no hit, or a design file with no line point and no exclusion; ends with the test count |
| `make formal` | the SymbiYosys proofs of `formal/`, each also present as SVA in a bound checker |
| `make mutants` | applies the deliberate test bugs of `dv/mutants/mutants.md` to copies and runs their tests |
| `make format` | runs `verible-verilog-format` over every hand-written RTL and checker file |
| `make model` | the Murphi models (needs the Debian package `rumur`, not run in CI) |
| `make synth` | ASAP7 synthesis and timing before placement of the block or one unit (`SYNTH_TOP=abt_filter`), not run in CI |
| `make pnr` | the OpenROAD flow from synthesis to the final report for one top (`LAYOUT_TOP=abt_ret`), timed at WC and BC and checked by `syn/pnr_report.py`, not run in CI |
| `make gatesim` | a synthesized or routed netlist in Icarus with the ASAP7 cell models: the reset check from unknown values, and cocotb tests on gates, not run in CI |

`.ci/run` installs ccache and the Python packages into `build/venv` and runs
lint, elab, formal, every mutant row, and then the test suite through `make
coverage`, whose last line is the test count. The proofs, the mutant rows
and the tests run one job per core. The test runner starts the unit benches and the top-level simulations
from one pool, longest first, and runs its longest modules as one simulation
per test. Verilator's C++ goes through ccache with the cache in
`build/ccache`, so a mutant copy recompiles only the files that its changed
line reaches, and a mutant row first runs the case that killed it in the
table. The top-level model's generated code is compiled at `-O1`, because at
Verilator's default `-Os` one file of input logic alone took about five
minutes of compile time. On a clean clone with an empty HOME and `CI=true`,
on the machine's eight cores with nothing else running, the whole of
`.ci/run` took 16 minutes (939 s wall) on this version with its 504 cases.
Release 1.0, with 460 cases, took 41 minutes (2,457 s wall) while a layout ran
beside it.
A test that is listed in `dv/known_failures.txt` still runs and is counted as
failed, but it does not fail CI. Every other failure does.

Every bench and the top level start the flops and RAM words that have no
reset from Verilator's random values (`--x-initial unique`,
`+verilator+rand+reset+2`), on the seed of the run. The values are drawn once
per simulation, so the runner also runs chosen unit cases alone under other
reset seeds (`FRESH_RUNS` in `dv/run.py`), runs each case of
`test_first_use` alone on two seeds, and runs `test_idle_inputs`, which drives
random data on every idle input and masked lane, on four seeds
(`SEED_RUNS`).

The memory model is cocotbext-axi's sparse memory behind our own AXI read
responder, which adds fixed or random latency, returns bursts out of order
and interleaves beats of different IDs. AxiRam itself answers in order, so it
could not be used as the responder.

## Measured results

All figures come from `make test` (or the same tests under `make coverage`).
The test named beside each figure writes it as a `METRIC` line into its own
log under `build/sim/top/`, and the miss latency of the unit bench is a log
message of `unit:miss`. Targets are the customer's.

| Figure | Target | Measured | Test |
|---|---|---|---|
| RGBA8 bilinear, one 64x64 texture, 2,000 warps | 0.9 quads per clock | 0.952 | top:test_perf:test_bilinear_throughput |
| RGBA8 bilinear, 16 textures of 16x16, 2,000 warps | 0.9 quads per clock | 0.950 | top:test_perf:test_bilinear_throughput_16_textures |
| BC7 bilinear, one 64x64 texture of random blocks, 2,000 warps | 0.9 quads per clock | 0.961 | top:test_perf:test_bilinear_throughput_bc7 |
| BC6H_SF16 bilinear, one 64x64 texture of random blocks, 2,000 warps | 0.9 quads per clock | 0.961 | top:test_perf:test_bilinear_throughput_bc6h |
| AXI R channel busy, minified trilinear, 256-cycle latency | 85% | 90.6% | top:test_perf:test_axi_read_utilisation |
| Worst error against the float64 equations, every format, N = 1 to 16 | 1 code UNORM8, 2 ULP FP16 | 0.306 of the bound | top:test_review:test_accuracy_every_probe_count |
| Double-bit error on a line filled for the same warp, isolated warp, acceptance to last result | 600 cycles | 594 | top:test_ecc:test_data_double_bit_fill |
| The same on a BC7 texture | 600 cycles | 594 | top:test_ecc:test_data_double_bit_fill_bc7 |
| The same on a BC6H_SF16 texture | 600 cycles | 594 | top:test_ecc:test_data_double_bit_fill_bc6h |
| Double-bit error on a resident line, isolated warp | 600 cycles | 333 | top:test_ecc:test_data_double_bit_resident |
| Streaming run, 5,000 warps, every slot busy, single-bit errors at 1 in 1,000 and double-bit at 1 in 10,000 word reads, detection to last result | no wrong result, 600 cycles | no wrong result, 61 detections in 759,688 word reads, 565 cycles worst | top:test_ecc_rate:test_data_error_rate |
| 16x anisotropic trilinear warps in every slot, errors in new lines of one warp, time added to that warp's last result against the same run without errors | 600 cycles | 260 (one error), 527 (two errors); from detection 1,312 and 1,579 | top:test_ecc_rate:test_anisotropic_recovery |
| Miss, tag stage allocation to AR with a TLB hit | about 6 cycles | 4 | unit:miss:miss_latency |
| Warp beat 0 to the AR of its first miss, at the ports | reported | 38 cycles | top:test_perf:test_miss_latency |
| Line fills in flight, held by the L2 model until the figure is reached | 128 | exactly 128, ARIDs 0x00 to 0x7F | top:test_ordering:test_fills_outstanding |
| Reset with every fill in flight, then clean traffic against the model | 128 | 128 fills and a refetch outstanding at the reset, every later result right | top:test_ordering:test_reset_many_fills |
| Translation walks in flight, held by the MMU model | 8 | exactly 8 | top:test_memory:test_walks_outstanding |

The streaming and directed figures count from detection, which the
specification puts 5 cycles before the refetch AR. The tests take each
detection from the data store itself and assert those 5 cycles on every
refetch, in the streaming and anisotropic runs and behind a run of 128 fill
completions (`top:test_refetch_timing:test_refetch_ar_after_detection`).

Coverage and proofs:

| Figure | Target | Measured | Source |
|---|---|---|---|
| RTL line coverage over the whole suite, with the exclusions of `dv/coverage/exclusions.txt` | 90% | 96.95% | make coverage |
| RTL branch coverage over the whole suite, with the exclusions of `dv/coverage/exclusions.txt` | 90% | 95.23% | make coverage |
| Functional cover points of `doc/testplan.rst` | all hit | all hit, including the 351 format by filter by address mode by view bins and the 179 BC7 and BC6H decode points | make coverage |
| SymbiYosys proofs | pass | 10 of 10 pass: 8 full (result return, footprint FIFO, miss table with its bus close queue, miss table progress within 7,647 cycles under a fair environment, data-store head, tag bank, tag stage with two tags in one set, front-end credits) and 2 bounded (front-end slot allocation and pick to depth 30, result order to depth 18) | make formal |
| Murphi models, each within five minutes | pass | all six runs pass: line protocol 1,221,828 states in 11 s; tag pipeline with the miss table's held PENDING and close registers, the refetch watch and the idle flag, 5 sub-passes and one error, 1,648,521 states in 122 s; two errors with the refetch's lost request word, 447,883 states in 89 s; a texel cache invalidate, 688,210 states in 104 s; a sub-pass that allocates and waits while its PENDING line's state flips, 287,360 states in 75 s; three errors with the refetch entry's ready held while its own close waits (the held-close case), 2 sub-passes, 112,028 states in 24 s. The machine's load average was between 3 and 10 | make model |
| Deliberate test bugs (34 rows that run) | every row killed, at most two waived | 32 killed, 2 waived as equivalent (M21, M29) | make mutants |

The mutant table holds 42 rows. The lines of M01, M07, M10, M14, M17 and M20
are gone since the filter, descriptor cache and miss table were rebuilt, and
those of M03 and M12 since the footprint FIFO and the cube front stall on
register copies, so M31 to M38 were drawn by the same script to bring the rows
that run back to 30. M39 to M42 were drawn after release 1.0 on the lines of
the BC6H and BC7 decode (the decoders, the texel unit and the decode
pipeline), with the draw script's `--files` option, and all four were killed.

The model checks itself over 3,000 random quads as well (0.30 of the bound,
`python -m model.selfcheck` in `dv/tb`).

## Synthesis

`make synth` runs the OpenROAD flow's synthesis on ASAP7 with the slang front
end and times the netlist at the slow corner (WC) before placement, against
the 3,125 ps clock. `syn/README.rst` gives the set-up. Each unit is
synthesized on its own from the same config and SDC through its flat-port
shell (`make synth SYNTH_TOP=<unit>`). Area is in square micrometres with the
macros, slack in picoseconds, and a positive slack meets 320 MHz. Every slack
is against an ideal clock, because the SDC sets no clock uncertainty or derate.

The whole block met 3,125 ps at WC before placement, by 454.7 ps with no
failing endpoint, in a hierarchical run (`make synth SYNTH_HIERARCHICAL=1`)
at the configuration's 4,096-bit memory limit. That run took 2 hours 20
minutes of synthesis with a peak of 5.9 GB, then the timing step. It is of
the RTL before the read of unreset state (microarchitecture document, Unreset
state), which changed four modules afterwards: the cube front gates its delay
RAM's read enable with a reset flag, the refetch entry gates its translation
request with the stop of a lost request word, the filter reads its border
colour RAM only for a pass that has a border texel, and the data store's
banks became a module of their own (`abt_data_bank`, proved equal to the
old store by a Yosys equivalence check), whose RAM is not read in a cycle
whose read takes the fill register. Each of those units was synthesized
again alone on the final RTL (their rows below), and the whole block has not
been synthesized again since. Nor has it been synthesized with the BC7 and
BC6H decoders that came after release 1.0. Decode, the only unit that they
changed beyond format tables of a few lines in the descriptor cache, the
addressing unit and the filter, meets 3,125 ps on its own with them
(`make synth SYNTH_TOP=abt_decode`, +878.8 ps, 400,447 cells against
213,079 without them). Its 40 worst paths all start at one
register of the descriptor cache's queue and end in the sampler cache's tag,
parity and flag flops, through the 64-entry tag compare and the allocation
that follows it in the same cycle, and all of its 200 worst endpoints are in
those flops, a unit that the later changes left as it was. The line update
path that failed in an earlier run (refetch word, SECDED decode and update
selection into every line-state flop) and the tag stage's lookup set
register that led an earlier run are not among them.

Every unit row was synthesized through its flat-port shell, the flat ones
with the speed ABC script and no resource sharing, and every unit row is of
the final RTL: the cube front, the miss table, the data store and the filter
were run again after their changes, decode after the BC7 and BC6H decoders
went in, the descriptor cache, the addressing unit and the filter after their
format tables took the new codes, and the other units' RTL did not change
after their runs. The filter's slack fell from +571.6 ps to +465.4 ps between
its last two runs, for a change of one case item in its denominator table.
Its worst path now runs from a multiply tap's product register to a lane
sum's alignment register, and why it moved has not been traced. A
positive worst slack means no failing endpoint, so no row has one.

| Unit | Cells | Area | Macros | Worst slack | RTL of the run |
|---|---|---|---|---|---|
| abt_fe | 68,456 | 42,875.6 | 12 | +1,297.2 | final |
| abt_dsc | 126,482 | 23,833.3 | 4 | +871.0 | final, with the BC7 and BC6H format codes |
| abt_cube | 380,048 | 54,783.3 | 25 | +486.2 | final |
| abt_lod | 51,044 | 7,607.7 | 0 | +1,324.3 | final |
| abt_addr | 175,455 | 23,025.2 | 0 | +1,277.6 | final, with the BC7 and BC6H format codes |
| abt_miss | 63,420 | 9,244.9 | 6 | +1,264.5 | final, flat |
| abt_utlb | 24,964 | 3,590.6 | 0 | +1,625.8 | final |
| abt_decode | 400,447 | 46,246.0 | 0 | +878.8 | final, with the BC7 and BC6H decoders |
| abt_filter | 462,999 | 57,376.1 | 2 | +465.4 | final, with the BC6H format codes |
| abt_ret | 3,831 | 614.4 | 0 | +1,235.7 | final |
| abt_fault | 6,433 | 1,390.8 | 2 | +1,377.8 | final |
| abt_regs | 10,964 | 1,313.4 | 0 | +1,031.9 | final |
| abt_tag | 174,996 | 23,303.9 | 0 | +575.0 | final, hierarchical |
| abt_fpfifo | 16,073 | 16,562.5 | 52 | +1,260.0 | final, hierarchical |
| abt_data | 86,295 | 24,496.2 | 48 | +1,101.3 | final, hierarchical |
| abt_tmu (whole block) | 2,078,655 | 340,266.9 | 151 | +454.7 | release 1.0 before its unreset fixes, without BC7 and BC6H, hierarchical |

The whole block is synthesized with `SYNTH_HIERARCHICAL=1`, which maps each
kept module on its own (525 of them in the last run). Flat, it did not finish
ABC in two attempts. The failing path of an earlier run, from the
miss table's refetch word to every line-state flop of the four tag banks, was
fixed by sending the update from a register with one copy per tag bank, and
the stall enables of the wide pipelines, the front end's pick and the
footprint FIFO's loads come from register copies (the fan-out counts of
`python3 syn/fanout.py <unit>` are in `syn/README.rst`). The block passes the
flow's memory check at the default 4,096 bits. No timing exception is
written.

The filter before its rebuild did not finish `make synth` (ABC stopped after
27 minutes at 14 GB), so its size before and after is compared in Yosys
word-level cells (`read_slang`, `proc`, `flatten`, `opt -fast`, `wreduce`,
`alumacc`, `stat` on `abt_filter_flat`): 95,446 cells with 2,338 adders and
440 multipliers before, 10,885 cells with 588 adders and 276 multipliers after.

## Layout

The block is two million cells, too large to lay out whole here, so `make pnr`
lays it out unit by unit: a unit of up to about 25,000 cells whole, a larger
one as sub-modules with flat ports. Each run uses `syn/config.mk` and
`syn/constraint.sdc`, the same files as `make synth`, routes to the end and
times the final database with extracted parasitics and the propagated clock at
the slow (WC) and fast (BC) corners, with separate minimum and maximum delays
on every port and no timing exception. The SDC sets no clock uncertainty or
derate here either, so beyond the propagated delays of the clock tree every
slack is against an ideal clock.
`syn/pnr_report.py` (run by `make pnr` and `make pnr-report`) fails on a
missing report or section, a line it cannot parse, an unrouted net, a router
DRC violation, a negative slack, or timing that did not come from the routed
design's extracted parasitics. `syn/pnr_corners.tcl`
stops when `6_final.spef` is missing or older than `6_final.odb`, rather than
falling back to global-route estimates.

| Top | What it is | Cells | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC |
|---|---|---|---|---|---|---|---|---|
| abt_ret | whole unit | 6,275 | 802.6 | +1,181.6 | +23.5 | +1,385.5 | +16.8 | 0 |
| abt_fault | whole unit | 9,547 | 1,645.9 | +1,170.3 | +61.4 | +1,372.0 | +3.5 | 0 |
| abt_regs | whole unit | 12,448 | 1,452.7 | +495.1 | +47.7 | +1,064.4 | +23.5 | 0 |
| abt_utlb | whole unit | 24,684 | 3,697.4 | +1,140.0 | +100.1 | +1,776.3 | +40.6 | 0 |
| abt_dsc_fill | sub-module of abt_dsc (with abt_dsc_level) | 6,384 | 813.3 | +1,349.9 | +23.0 | +1,467.9 | +17.3 | 0 |
| abt_miss_refetch | sub-module of abt_miss, again on the final RTL | 1,556 | 206.0 | +1,401.6 | +7.0 | +1,494.1 | +9.0 | 0 |
| abt_miss_ar | sub-module of abt_miss | 4,121 | 1,023.6 | +827.0 | +24.4 | +1,235.6 | +0.4 | 0 |
| abt_miss_xlate | sub-module of abt_miss | 2,353 | 262.1 | +1,005.6 | +6.8 | +1,306.4 | +12.0 | 0 |
| abt_miss_slots | sub-module of abt_miss | 3,934 | 1,064.0 | +688.2 | +42.6 | +1,141.0 | +7.9 | 0 |
| abt_lod_lane | one of the 4 lanes of abt_lod | 9,830 | 1,294.1 | +1,220.3 | +54.7 | +1,853.6 | +27.2 | 0 |
| abt_filter_tap | one of the 20 multiply taps of abt_filter | 11,700 | 1,423.2 | +824.2 | +44.4 | +1,641.0 | +22.1 | 0 |
| abt_addr_coord | one of the 8 axis units of abt_addr | 9,098 | 1,127.2 | +1,094.7 | +45.0 | +1,781.0 | +16.2 | 0 |
| abt_dsc_prefetch | sub-module of abt_dsc (prefetch hints) | 1,223 | 163.5 | +1,790.1 | +10.0 | +2,096.3 | +14.8 | 0 |
| abt_dsc_faults | sub-module of abt_dsc (fault queues) | 2,390 | 298.2 | +1,703.8 | +7.9 | +2,029.9 | +8.8 | 0 |
| abt_miss_route | sub-module of abt_miss (R channel), 60 um die set by its pins | 6,257 | 652.9 | +1,099.1 | +46.8 | +1,354.9 | +18.3 | 0 |
| abt_fp32_add | FP32 adder, 6 in each of the cube's 4 face units and 6 in its front | 2,600 | 314.9 | +904.9 | +12.0 | +1,700.0 | +17.6 | 0 |
| abt_fp32_mul | FP32 multiplier, 14 in each of the cube's 4 face units | 4,287 | 504.3 | +884.3 | +16.9 | +1,666.9 | +15.3 | 0 |
| abt_decode_texel | one of the 16 texel units of abt_decode, with its BC7 and BC6H decoders | 22,546 | 2,581.5 | +144.5 | +70.6 | +1,290.5 | +29.7 | 0 |
| abt_miss_update | sub-module of abt_miss (line state updates), 20 um die | 435 | 56.6 | +1,191.0 | +8.5 | +1,395.8 | +12.0 | 0 |
| abt_data_head | sub-module of abt_data (head check and bank issue, no flops), 60 um die set by its pins | 2,011 | 193.4 | +779.1 | +46.6 | +1,207.8 | +43.1 | 0 |
| abt_miss_close | sub-module of abt_miss (entry close), through its flat shell | 8,618 | 1,146.6 | +724.6 | +58.7 | +1,251.4 | +26.5 | 0 |
| abt_cube_recip | reciprocal of one of the 4 face units of abt_cube | 15,771 | 1,963.3 | +628.3 | +51.0 | +1,559.6 | +24.1 | 0 |
| abt_filter_round | one of the 16 lane and channel ends of abt_filter | 4,416 | 506.6 | +632.9 | +18.5 | +1,582.7 | +15.3 | 0 |
| abt_cube_layer | array layer select of one of the 4 lanes of abt_cube, no flops, 20 um die | 472 | 48.3 | +492.0 | +141.2 | +1,073.1 | +89.0 | 0 |
| abt_addr_seq | pass sequencer of abt_addr, 90 um die set by its pins | 19,458 | 1,957.0 | +1,007.0 | +80.8 | +1,307.5 | +24.8 | 0 |
| abt_filter_sum | one of the 16 lane and channel sums of abt_filter | 11,855 | 1,431.1 | +778.3 | +54.4 | +1,636.9 | +17.0 | 0 |
| abt_dsc_meta | tags of abt_dsc, reduced to 16 of its 64 entries (ENTRIES 16) | 13,058 | 1,788.2 | +401.0 | +65.3 | +1,034.4 | +28.7 | 0 |
| abt_dsc_fetch | fetch slots of abt_dsc, reduced to 8 of its 16 per cache (FETCHES 8), through its flat shell | 22,864 | 3,091.8 | +741.7 | +76.3 | +1,407.5 | +26.4 | 0 |
| abt_data_bank | one of the 8 banks of abt_data_store, 4 um halos at 25% utilization | 5,188 | 2,279.4 | +842.3 | +77.9 | +1,635.5 | +9.3 | 0 |
| abt_tag_bank | one of the 4 tag banks of abt_tag, whole | 37,896 | 5,129.8 | +15.2 | +99.3 | +737.0 | +49.1 | 0 |
| abt_addr_split | sub-pass split of abt_addr, whole | 21,783 | 2,712.0 | +797.0 | +38.6 | +1,310.3 | +27.6 | 0 |

Each row is `make pnr LAYOUT_TOP=<top>`, every net routed. Cells count the
clock tree and the hold buffers but no fillers, taps or decaps. The
`abt_fault` run started before the repair after clock tree synthesis moved
into `syn/pnr_cts_repair.tcl`, so it used the flow's own repair and no hold
margin, unlike the committed configuration. Six rows (from `abt_miss_ar`
to `abt_addr_coord`) were laid out on earlier RTL of this release, and the
other rows from `abt_miss_refetch` on through the report script that accepts
only the routed SPEF. `abt_miss_route` did not reach placement at the shared 40%
utilization, because its 1,641 pins need more die perimeter than that gives.
On its second attempt, with a 60 um die set by its pins, it routed clean. The
work folders of the first twelve layouts are not kept with the project, so
the report script's new check on the parasitics source has not been run over
them. Their corner script timed on the routed SPEF whenever `6_final.spef`
existed and fell back to global-route estimates only without it, and no row
has been re-read to confirm its source.

Eleven more tops went through `make pnr` on RTL whose modules did not change
afterwards. The line state updates and the entry close of the miss
table, the data store's head check, the cube's reciprocal and layer select,
the addressing unit's pass sequencer, the filter's lane end and lane sum, and
the descriptor cache's tags at a reduced size routed clean (rows above).
`abt_data_head` and `abt_cube_layer` have no flops and are timed from their
inputs to their outputs.

Four more routed clean on the final RTL. The refetch entry
(`abt_miss_refetch`) was laid out again after its translation gate. The
descriptor cache's fetch slots ran at 8 of their 16 slots per cache
(`LAYOUT_PARAMS_abt_dsc_fetch`), and came out at 22,864 cells, above their
estimate, with 2,112 hold buffers. The data store's eight banks are one
module each (`abt_data_bank`), so one bank with its six
register files covers the store, and it routed clean with 4 um macro halos at
25% utilization, also after the read gate of the final RTL. One tag bank
(`abt_tag_bank`, 37,896 cells, whole) took 63 minutes of detailed
routing and meets the slow corner by only 15.2 ps, the thinnest setup margin
of any layout. Its worst path runs from the `lookup_set` input through the
victim pick to the `victim_way` output, so it is timed against both port
budgets of 781 ps, where inside the tag stage it runs between registers.

The whole footprint FIFO is a miss after two attempts (see Known issues): its
second attempt, with 4 um macro halos at 25% utilization, placed and routed
globally, but detailed routing outgrew the machine's 24 GB, and no setting
was found that clearly lowers the router's memory. The data store's read and
check stages (`abt_data_check`, on a 135 um die set by its 3,725 pins) are a
miss after two attempts too. The first failed at clock tree synthesis: hold
repair inserted 14,534 buffers on 2,122 endpoints fed from input ports, hit
the cap of 100% of the instances that `syn/pnr_cts_repair.tcl` sets, and left
-124.3 ps. The second asked for a cap of 200% for this top, which the flow's
`repair_timing` refuses (STA-0576, it takes 0 to 100), so it stopped before
any repair. Its best figure is the first attempt's -124.3 ps of hold slack
after clock tree synthesis, with no routing. A second call of the repair after
the first has stopped at the cap would allow about as many buffers again, and
that has not been tried.

The addressing unit's sub-pass split (`abt_addr_split`, whole, on RTL that
has not changed since) routed clean alone on the machine in 24 minutes, 19 of
them in detailed routing at a peak of 9.0 GB. Hold repair after clock tree
synthesis added 5,631 buffers. The front end's request RAM (`abt_fe_reqram`)
is a miss after two attempts. Both stopped after clock tree synthesis, when
hold repair reached the cap of 100% hold buffers on input bits that feed its
write code flops and RAM write data, against the 20 ps hold budget of every
input. The second attempt, at 60% utilization on a die of 250 um, left
-124.7 ps after 42,181 hold buffers, with no routing. `syn/README.rst` gives
both attempts and the run order.

The decode texel unit was laid out again after release 1.0 with its BC7 and
BC6H decoders and the three stages that every format now passes (28 minutes
with six cores, 17 of them in detailed routing at a peak of 8.5 GB). Its row
above is of that run. In release 1.0, without the decoders, it had 11,890
cells and met the slow corner by only 56.8 ps.

The modules below have no layout. Cell counts are from `make synth
SYNTH_TOP=<unit>`.

| Module | Why no layout covers it |
|---|---|
| `abt_fpfifo` | a miss after two attempts: detailed placement failed in the first, and detailed routing outgrew the machine's memory in the second |
| `abt_data_check` | a miss after two attempts: hold repair stopped at the 100% cap in the first, and the flow refused the 200% cap of the second |
| `abt_fe_reqram` | a miss after two attempts: hold repair stopped at the 100% cap after clock tree synthesis in both, with -124.7 ps left in the second |
| `abt_data_pass` | about 60,000 cells with no size parameter, too large for one run here |
| `abt_cube_face` | about 80,000 cells with no size parameter; its reciprocal and FP32 units have tops of their own |
| `abt_addr_foot` | about 46,000 cells with no size parameter |
| `abt_skid_wide` | its payload is a type parameter, so a top needs a shell with one instance's payload, and none is written |
| logic of the units themselves: the tag stage's lookup, the front end's slot table, pick and output FIFO, the descriptor cache's queue, lookup and RAM wrappers, the miss table's entry words, allocation and beat handling, the cube front, the stage registers and skids of decode, filter and addressing, the filter's weights and border RAM, and the LOD logic around its lanes | only a whole-unit layout covers it, and every such unit is past the 60,000 cells that one run here can route, except `abt_lod` (51,044), which could run alone and has not; splitting the rest out would need an RTL change |

## Gate-level simulation

`make gatesim` takes a netlist into Icarus with the platform's ASAP7 cell
models and our own models of the four RAM macros (`dv/gatesim/README.rst`).
The reset check starts every flop at X, holds reset for the specification's
minimum of one cycle, and checks that each control output is known and at
its reset value in that cycle and in the first cycle after reset.
`GATESIM_SIM=verilator` runs the same check in Verilator from six start
states instead of X (all zeros, all ones and four seeds), which samples start
states and is no X check, so Icarus stays the simulator of record. A cocotb
test then runs on the netlist where one is listed, with an X watch that fails
it at the first X or Z on a control output.

The whole-block netlist of `make synth`, of the RTL before the unreset fixes
(see Synthesis), passes `make gatesim GATESIM_INLINE=1`. No netlist of the
final RTL has been simulated on gates, except the addressing unit's, whose
RTL the fixes left as it was. The reset check finds the request credit,
result valid, ARVALID, RREADY, the MMU request valid and response ready,
PREADY, PSLVERR, PRDATA and the interrupt known and at their reset values.
`test_gate_bilinear` then sends three warps of RGBA8 bilinear on a cold cache
and checks all 24 results against the reference model, with no mismatch and
no X on a control output. With `GATESIM_INLINE=1` each cell instance is
replaced by the gates and primitives of its platform model before Icarus
reads the netlist. Each Icarus build took 156 s with a peak of 13.5 GB, the
reset check ran in 72 s at 3.9 GB and the test in 186 s at 4.0 GB, 11
minutes in all.

The block's test starts every flop and RAM word at zero (`GATESIM_START=zero`,
the default for `abt_tmu`), while the reset check starts from X. From X the
test stops in the descriptor cache: synthesis folded the clear of the level
unit's running sum into the sum's adder, and Icarus evaluates each gate on
its own, so it cannot see that the clear masks the X of the old sum (the
gates are named in `dv/gatesim/README.rst`). The sum is zero after the clear
in silicon and in the RTL. The zero start is a filtered copy of the
platform's flop primitive, made at build time by `dv/gatesim/zero_start.py`.
An earlier netlist of this release also had the addressing unit's ready to
LOD follow the unreset quad data while no quad was valid. The RTL now holds
that ready high whenever no quad is valid.

Decode's netlist with the BC7 and BC6H decoders (`make synth
SYNTH_TOP=abt_decode` after release 1.0) passes the reset check from X too
(`make gatesim GATESIM_TOP=abt_decode GATESIM_INLINE=1`, its two control
outputs, 286 s). The reset check passes on the netlists of all fifteen units
of release 1.0 as well (`make gatesim GATESIM_TOP=<unit>`), and the unit benches of the micro-TLB, the
descriptor cache and the addressing unit run on their netlists (`make gatesim
GATESIM_TOP=abt_utlb`, `abt_dsc`, `abt_addr`), the last two also with X on
every data input while its valid is low. On the netlists of the RTL before
the unreset fixes the miss table's, the data store's and decode's reset
checks pass, and on the addressing unit's netlist the unit
passes its reset check and five of its six cases. Its idle-X split case fails
on gates only. The same stimulus on the RTL, with random data on the idle
quad input and in every lane field that no pass reads, over five fill seeds,
gives exactly the sub-passes of a run with zeros there
(`unit:addr:test_unloaded_data`). On the netlist the X enters passes that
are held while the unit stalls, through four flops whose hold was merged by
synthesis into the last gates of their data logic, where two branches cancel
in silicon and Icarus sees an X and its inverse. The flops and gates are
named in `dv/gatesim/README.rst`. The descriptor cache's cases ran on its
netlist of the RTL before the last changes, which left that unit as it was,
and passed.

## Release status

Release 1.0 is the commit "Release 1.0: the request RAM's layout is a miss
after two attempts, and the README calls the block release 1.0" (tag `v1.0`
where tags are kept). This version adds the BC6H and BC7 formats to it, and
their closure is not complete (see BC6H and BC7 below). The next paragraphs
are the release statement.

Release 1.0 has every feature of the first release (see Features), and no
data corruption or hang is known. Every top of the layout
table has passed `make pnr` at both corners or is listed as a miss after two
attempts (the footprint FIFO, the data store's read and check stages and the
front end's request RAM). The whole block met 3,125 ps at WC before
placement on the RTL before the unreset fixes below, and every unit that those
fixes changed meets it again on its own on the final RTL (see Synthesis). The
known issues below stay as measured. A read of every RTL file
for state read before it is written found three reads of RAM words that had
never been written, none of which reached a result, and a translation request
sent by a refetch whose request word was lost, whose answer would have gone
to the next refetch. All four are fixed, each with a test or an assertion
that fails without the fix (microarchitecture document, Unreset state).

What was run for release 1.0, on its final RTL:

| Check | Make target | Result |
|---|---|---|
| Lint, with and without the checkers | `make lint` | pass |
| Elaboration | `make elab` | pass |
| Unit benches and top-level tests | `make test`, `make coverage` | 460 passed, 0 failed, none listed as known failures |
| Coverage | `make coverage` | 97.87% of lines, 96.72% of branches, every cover point hit |
| Proofs | `make formal` | 10 of 10 pass |
| Deliberate test bugs | `make mutants` | 28 killed, 2 waived as equivalent |
| Murphi models | `make model` | six runs pass (not run again, the models and the protocol did not change) |
| Synthesis and timing at WC before placement | `make synth`, `make synth SYNTH_HIERARCHICAL=1` | every unit positive on the final RTL; the whole block +454.7 ps, no failing endpoint, on the RTL before the unreset fixes (see Synthesis) |
| Layout at WC and BC | `make pnr LAYOUT_TOP=<top>` | 31 tops routed with every net, no DRC violation and positive setup and hold slack at both corners, six of them on earlier RTL of this release (see Layout); `abt_fpfifo`, `abt_data_check` and `abt_fe_reqram` misses after two attempts |
| Gate-level simulation | `make gatesim GATESIM_INLINE=1` | on the netlists of the RTL before the unreset fixes: the whole block's reset check from X and its bilinear test from a zero start pass; every unit's reset check passes; one of the addressing unit's six cases on gates fails, a limit of four-valued simulation (Known issues); `make gatesim GATESIM_TOP=abt_addr` ran again on the addressing unit's netlist, whose RTL the fixes left as it was |

### BC6H and BC7

The first feature after release 1.0 adds format codes 10 BC6H_UF16, 11
BC6H_SF16 and 12 BC7 (specification, Texel conversion, BC7 and BC6H). Each of
the 16 texel units of decode has a BC7 and a BC6H decoder of three stages, and
every format now passes those three stages, so a hit takes three cycles more.
The model's decoders were written from the specification by verifiers who did
not read the RTL. BC7 is checked against Pillow's decoder, and BC6H, as FP16
bits, against a second decoder written from the specification by another
verifier (design review, DR-30 to DR-32). What was run on this version:

| Check | Make target | Result |
|---|---|---|
| Lint, elaboration, proofs | `make lint`, `make elab`, `make formal` | pass, 10 of 10 proofs |
| Unit benches and top-level tests | `make coverage` | 504 passed, 0 failed, none listed as known failures; 96.95% of lines, 95.23% of branches, every cover point hit |
| Decoder bench, model cross-checks | `make test` (`unit:bptc`) | 19 cases: every BC7 mode, partition shape, rotation and index selection, every BC6H mode in both signednesses, both -Inf blocks and the reserved modes, against the model; the model against Pillow (BC7) and the second decoder (BC6H) |
| Top-level BC6H and BC7 tests | `make test` (`top:test_bptc`) | 2D, array and cube views, nearest, bilinear, trilinear and 16x anisotropic filtering, border and mirror, BC7 with sRGB, both BC6H formats, reserved blocks, both -Inf blocks and the descriptor rules, against the model |
| Throughput and recovery | `make test` | BC7 and BC6H_SF16 bilinear 0.961 quads per clock; isolated recovery 594 cycles for RGBA8, BC7 and BC6H (see Measured results) |
| Deliberate test bugs | `make mutants` | M39 to M42 on the decode lines, all four killed |
| Decode synthesis | `make synth SYNTH_TOP=abt_decode` | 400,447 cells, +878.8 ps at WC |
| Texel unit layout | `make pnr LAYOUT_TOP=abt_decode_texel` | 22,546 cells, setup +144.5 ps WC, hold +29.7 ps BC, 0 DRC |
| Decode's reset check on gates | `make gatesim GATESIM_TOP=abt_decode GATESIM_INLINE=1` | pass from X, both control outputs known and at their reset values |

Not yet run on this version, so the feature is not closed: the whole-block
`make synth` (last run on release 1.0's RTL before its unreset fixes), and
every gate-level run except
decode's reset check, which passes (see Gate-level simulation).

## Known issues

Each line is a failing test, a missed target, a check not run or a part not
yet built, with its reason. Failing tests are also in `dv/known_failures.txt`,
so CI runs them without failing on them. No test is listed there now.

- The BC6H and BC7 feature is not closed. The whole block has not been synthesized with the decoders (`make synth`, about 2 hours 20 minutes with the machine alone), and no gate-level run but decode's reset check has used a netlist with the decoders. Decode alone meets 3,125 ps with them (+878.8 ps) and its texel unit routes clean at both corners.
- The coverage figures leave out, each with its reason in `dv/coverage/exclusions.txt`, the checkers, the interfaces, the packages of parameters, types and constant tables, and three files of instances and continuous assignments (the top level, the data store and the data unit). Verilator gives a continuous assignment no line point, so the two assignments of the data unit with logic in them (`refetch_wait` and `release_valid`) are not measured by line coverage.
- Line and branch coverage of the new decode files is below the suite's figure: the BC6H and BC7 tables package 31.6% of lines, the texel unit 81.0% of lines and 67.5% of branches, the BC6H decoder 89.8% and 60.3%. The points left are `return` lines inside functions (the mode table and unquantization of the BC6H decoder, the table look-ups, and the BC1 to BC5 palettes of the texel unit), which the cases of every mode and format do reach, as the decoder bench's checks against the model show. Verilator gave them no count, and why has not been traced.
- Three readings of the BC6H text were settled by the Direct3D 11 decoder, which the specification names as matching. The block format table of the Khronos text leaves out the bit of the fourth blue endpoint at bit 76 in two modes and never places the 5-bit partition field (bits 77 to 81), a signed transformed endpoint is sign-extended again after it wraps, and an interpolated -1 gives +0.0 rather than the sign bit alone (the specification says so). The model, the second decoder and the RTL all follow Direct3D there, so a reading that all three share would not be caught by comparing them. Pillow's BC7 decoder gives alpha 255 for a reserved block where the specification gives 0, so reserved BC7 blocks are checked against the specification, not against Pillow.
- A refetch's closing ERROR, and any fill close behind it in the miss table's held close register, leaves that register only in a cycle that does not follow an R handshake, so it waits for as long as R beats arrive back to back. The refetch entry is not ready during that wait. That is the price of taking the entry's ready from a flop, and it fixes the held-close case of the tag pipeline model (a second refetch of a line taken while the first refetch's ERROR still waited, DR-29), which `top:test_refetch_timing:test_second_refetch_ahead_of_held_close` and `top:test_refetch_xlate:test_second_refetch_ahead_of_held_xlate_close` (the same case through a translation fault) now check. Under a long run of back-to-back R beats with a refetch closing in it, the next refetch's AR comes that much later. No test measures the longest such wait.
- The whole block's gate-level test starts every flop and RAM word at zero, because from X it stops on an X that synthesis hid in the descriptor cache's level sum and that four-valued simulation cannot resolve (see Gate-level simulation). The reset check starts from X. Only one whole-block test runs on gates (three warps, 24 results), and no routed netlist of the block exists.
- Layouts exist for 31 tops (see Layout). One tag bank meets the slow corner after routing by only 15.2 ps, and the miss table's AR stage the fast corner's hold by 0.4 ps, both against a clock with no uncertainty or derate, so neither margin allows for clock jitter or on-chip variation. Three tops are misses after two attempts. The front end's request RAM (`abt_fe_reqram`) stopped after clock tree synthesis in both attempts, when hold repair reached its cap of 100% hold buffers on input bits that feed its write code flops and RAM write data, with -316.7 ps and then, at 60% utilization on a smaller die, -124.7 ps of hold slack left, and no routing. The whole footprint FIFO (`abt_fpfifo`, 52 macros) failed detailed placement (DPL-0036) in its first attempt, and in its second, with 4 um macro halos at 25% utilization, it placed every cell, finished clock tree synthesis and routed globally with no overflow (17.9% of the routing resource), but detailed routing grew past the machine's memory (stopped at 23.9 GB at half of its first pass with 3,121 violations open), and no setting was found that clearly lowers the router's memory. The data store's read and check stages (`abt_data_check`) stopped at the 100% hold-buffer cap after clock tree synthesis with -124.3 ps of hold slack left on paths from input ports, and the second attempt's 200% cap is refused by the flow's repair (STA-0576), so no timing after routing exists for either. `abt_tag` and `abt_data` are covered only by the layouts of their parts listed under Layout.
- Some nets still fan out from logic or one flop to many loads, from `python3 syn/fanout.py <unit>` on generic gates: the front end's three-entry output FIFO in flops (read pointer 2,683 and 1,350 loads, three write enables of 1,333), the front end's `req_valid` (321) and `req_lane_mask` (257 per bit) inputs, the footprint FIFO side RAM's registered read row (1,584), and flop-driven data selects in the addressing unit (up to 753) and the cube front (513).
- The isolated recovery figure, 594 cycles (`top:test_ecc:test_data_double_bit_fill`, and the same for a BC7 and a BC6H warp), is 6 cycles inside its 600-cycle target. It was 591 in release 1.0, and the three decoder stages that every format passes since BC6H and BC7 added three cycles. The registered line update added a cycle from a fill's last beat to READY, and the data store takes it back by reading a line whose READY is still in the miss table's output register, through a write-to-read bypass fed by per-bank fill registers (`unit:cache:fill_to_read` fails if the two cycles grow).
- Proof limits (`formal/README.rst`): the front end's result order is proved to depth 18, which does not reach a result from a reused warp slot (that needs depth 24, and each step past 17 takes minutes), and its slot allocation and pick to depth 30. No front-end proof covers parks, replays or cancels, and the same-id rows are checked in simulation only. The miss table progress bound of 7,647 cycles holds only under the fair environment written in its harness (ready inputs held high, answers within 3 cycles, runs of at most 4 R beats, a gap after each table AR), and the close queue's distinctness and count are checked in simulation only, because their proof took 8 minutes. `tag_refcount.sby` reaches a fully locked set only through PENDING ways in its induction, and no cover trace shows one.
- The Murphi tag pipeline model runs 5 sub-passes with one error, 3 sub-passes with two errors (the refetch run), 4 with a texel cache invalidate, 3 in the run where a sub-pass waits while its PENDING line's state flips, and 2 with three errors (the held-close run), to stay within five minutes. With three errors and 3 sub-passes it also passes, in 189 s without the liveness check and 597 s with it, which is too long for `make model`. Its first run checks deadlock but not that the head never waits forever. It leaves out the refetch's translation and its faults, the fault manager stalling bus-error records, fills' beats before the last, the order of the bus close queue and the data store's read stage ahead of its check stage (`model/README.rst`). Because it has no fill beats before the last, a held refetch close can wait in any clock of the model, which covers more orders than the RTL's wait for a clock without an R beat.
- A line whose walk faulted and whose tag parity then goes bad goes to the refetch entry, which closes it with the data flag, so its quads return DATA_ERROR and the case counts REFETCH (as the specification now says). Only a double-bit error or a bad state leads to a refetch that fetches.
- Both SECDED copies of a fill entry's slot failing at once is outside the specification's fault model. So is a refetch entry whose request word and its second copy of the slot are both uncorrectable at once: the entry then knows no slot to close, sends no update, and the data store's head waits for it forever.
- A quad whose descriptor prefetch failed pays one more full fetch latency at its own lookup, because a failed prefetch fills nothing.
- The injection tests find lines, FIFO entries, miss entries, TLB entries, counters and descriptor-cache metadata through internal hierarchy names, so a rename breaks them (with an error, not silently). The prefetch test reaches into the L2 model's private beat driver to return the data the L2 held when it took the AR. cocotb keeps only the last write to a handle in a time step, so every injection helper composes the flips of one handle in one time step before it writes.
- The split-pass window tests (`top:test_update_window:test_split_pass_invalidate/kind=...` and `test_split_pass_own_clear/kind=...`) accept either order of the two sub-passes, as the specification allows, and in all 54 of their cases this RTL looked up the line's own sub-pass first. `test_split_pass_locked_first` reaches the other order by putting the new line of the locked set on lanes 0 and 1, and checks from the ports that it was taken. That stimulus depends on this RTL looking up the lanes-0-and-1 line first, which the specification does not require, so a design that changes the order would fail the test with a message naming the order.
- The descriptor prefetch drops a hint equal to the last one it queued, even when that one has left the queue, which costs a prefetch but never a wrong result.
- `gate:test_gate_addr:test_split_idle_x` (`make gatesim GATESIM_TOP=abt_addr`, not in CI) fails on the addressing unit's netlist and is a limit of four-valued simulation, not of the RTL. With X on the idle quad input, passes held while the unit stalls turn X through four flops whose hold synthesis merged into the last gates of their data logic, where two branches cancel (the flops and gates are named in `dv/gatesim/README.rst`). The RTL gives the same sub-passes with random or zero data there (`unit:addr:test_unloaded_data`). The X watch of the gate tests sees only output ports, so internal control state can go X on gates without it firing.
- Three tests pass without reaching everything they aim at. `top:test_refetch_beats:test_late_beats_after_lost_word_close` tries to make a refetch that lost its request word close its line before its last R beat, so that a second refetch could see a stale beat, but this RTL closes such a refetch only after its last beat, so the test checks the ordering and the results and never reaches the stale beat (it logs `refetch_late_beat_rounds_reached=0`). `top:test_spec_rules:test_replay_keeps_age` would catch a design that issues by slot number instead of age only if the younger warps sat in lower slots, which the ports do not show. `top:test_spec_rules:test_idle_clear_with_table_fetch_outstanding` holds a prefetch outstanding on AR or R, but not one still waiting in the hint queue, which cannot be the only thing outstanding at the ports.
- Not tested: a second fill queued behind a held fill on the same page across a TLB invalidate, whose frame the specification leaves open.
- The read of unreset state (microarchitecture document, Unreset state) covers every RTL file, but its conclusions are checked only where a bench or an assertion reaches them. `abt_fault` has no unit bench, so its rows rest on reading the code and on the top-level park tests. The miss table's proofs model no bit errors in flops, so the paths of a lost refetch word are checked in simulation only. The filter's border colour read is safe because a non-null pass names a sampler entry whose fill wrote its colour, which `a_border_read_written` asserts in every simulation and no proof shows.
- Random start values are drawn once per simulation. In a unit bench only the first case of a run and the cases listed in `FRESH_RUNS` start from them, and the LOD bench has no such list. `test_idle_inputs` runs on four seeds and `test_first_use` on two, every other top-level module on the run's one seed. The idle noise is off during resets in mid-traffic, line-fill bus errors, CANCEL and ECC injection, the idle-input test compares fault records as a set rather than in order and parks one warp, and the second passes of `test_first_use` over the TLB and the texel cache are checked only loosely, because the specification leaves replacement free.
- The mutant draw treats `rewind` as data rather than control, may draw a line inside a reset branch, and draws only from `rtl/units`.
