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
`formal/README.rst` the proofs, `syn/README.rst` the synthesis set-up, and
`model/` holds the Murphi models of the cache line life cycle. Software sees
the block through `include/abt_tmu_regs.h`.

## Features

The features below run in the top-level tests against the reference model.

- Ops SAMPLE, SAMPLE_BIAS, SAMPLE_LOD and SAMPLE_GRAD on 2D, 2D array and cube views.
- Wrap, mirror, clamp to edge and clamp to border per axis, including 1x1 levels.
- LOD from quad derivatives or gradients, bias and clamp, 15 levels, nearest and linear mip filtering.
- Anisotropic filtering with 1 to 16 probes at the Vulkan probe positions.
- Cube face selection with seamless edges and corner averaging.
- Formats RGBA8, RGBA8 sRGB, RGB10A2, RG16F, RGBA16F, R32F and BC1 to BC5.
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
| `make test` | every unit bench and top-level test, then one line `N passed, N failed` |
| `make coverage` | the same suite built with line coverage, then the line, branch and cover point report; ends with the test count |
| `make formal` | the SymbiYosys proofs of `formal/`, each also present as SVA in a bound checker |
| `make mutants` | applies the deliberate test bugs of `dv/mutants/mutants.md` to copies and runs their tests |
| `make format` | runs `verible-verilog-format` over every hand-written RTL and checker file |
| `make model` | the Murphi models (needs the Debian package `rumur`, not run in CI) |
| `make synth` | ASAP7 synthesis and timing before placement of the block or one unit (`SYNTH_TOP=abt_filter`), not run in CI |

`.ci/run` installs the Python packages into `build/venv` and runs lint, elab,
formal, every mutant row, and then the test suite through `make coverage`,
whose last line is the test count. On a clean clone on an 8-core machine the
whole of `.ci/run` took 29 minutes (formal about 4, mutants 7, the suite
under coverage 17) while synthesis runs and other builds shared the machine.
A test that is listed in `dv/known_failures.txt` still runs and is counted as
failed, but it does not fail CI. Every other failure does.

The memory model is cocotbext-axi's sparse memory behind our own AXI read
responder, which adds fixed or random latency, returns bursts out of order
and interleaves beats of different IDs. AxiRam itself answers in order, so it
could not be used as the responder.

## Measured results

All figures come from `make test` (or the same tests under `make coverage`),
which prints them as `METRIC` lines; the test that prints each one is named
beside it. Targets are the customer's.

| Figure | Target | Measured | Test |
|---|---|---|---|
| RGBA8 bilinear, one 64x64 texture, 2,000 warps | 0.9 quads per clock | 0.952 | top:test_perf:test_bilinear_throughput |
| RGBA8 bilinear, 16 textures of 16x16, 2,000 warps | 0.9 quads per clock | 0.951 | top:test_perf:test_bilinear_throughput_16_textures |
| AXI R channel busy, minified trilinear, 256-cycle latency | 85% | 90.6% | top:test_perf:test_axi_read_utilisation |
| Worst error against the float64 equations, every format, N = 1 to 16 | 1 code UNORM8, 2 ULP FP16 | 0.31 of the bound | top:test_review:test_accuracy_every_probe_count |
| Double-bit error on a line filled for the same warp, isolated warp, acceptance to last result | 600 cycles | 591 | top:test_ecc:test_data_double_bit_fill |
| Double-bit error on a resident line, isolated warp | 600 cycles | 330 | top:test_ecc:test_data_double_bit_resident |
| Streaming run, 5,000 warps, every slot busy, single-bit errors at 1 in 1,000 and double-bit at 1 in 10,000 word reads, detection to last result | no wrong result, 600 cycles | no wrong result, 36 detections, 320 cycles worst | top:test_ecc_rate:test_data_error_rate |
| 16x anisotropic trilinear warps in every slot, error in a warp's first sub-pass, detection to last result | reported, not bounded | 1,305 (one error), 1,572 (two errors) | top:test_ecc_rate:test_anisotropic_recovery |
| Miss, tag stage allocation to AR with a TLB hit | about 6 cycles | 4 | unit:miss:miss_latency |
| Warp beat 0 to the AR of its first miss, at the ports | reported | 38 cycles | top:test_perf:test_miss_latency |
| Line fills in flight | 128 | 128 | top:test_ordering:test_fills_outstanding |

Coverage and proofs:

| Figure | Target | Measured | Source |
|---|---|---|---|
| RTL line coverage over the whole suite, checkers excluded | 90% | 97.28% | make coverage |
| RTL branch coverage over the whole suite, checkers excluded | 90% | 95.34% | make coverage |
| Functional cover points of `doc/testplan.rst` | all hit | all hit, including the 270 format by filter by address mode by view bins | make coverage |
| SymbiYosys proofs | pass | 8 of 8 pass: 6 full (result return, footprint FIFO, miss table, data-store head, tag bank, tag stage reference counts) and 2 bounded (front end at depths 16 and 18) | make formal |
| Murphi models, each within five minutes | pass | both pass: line protocol 1,221,828 states in 23 to 37 s, tag pipeline 414,478 states in 90 to 114 s, 8 threads on a loaded machine | make model |
| Deliberate test bugs (30 rows that run) | every row killed, at most two waived | 28 killed, 2 waived as equivalent (M21, M29), 425 s with 6 jobs | make mutants |

The mutant table holds 36 rows. The lines of M01, M07, M10, M14, M17 and M20
are gone since the filter, descriptor cache and miss table were rebuilt, so
M31 to M36 were drawn by the same script to bring the rows that run back to 30.

The model checks itself over 3,000 random quads as well (0.31 of the bound,
`python -m model.selfcheck` in `dv/tb`).

## Synthesis

`make synth` runs the OpenROAD flow's synthesis on ASAP7 with the slang front
end and times the netlist at the slow corner (WC) before placement, against
the 3,125 ps clock. `syn/README.rst` gives the set-up. Each unit was
synthesized on its own from the same config and SDC through its flat-port
shell (`make synth SYNTH_TOP=<unit>`). Area is in square micrometres with the
macros, slack in picoseconds, and a positive slack meets 320 MHz.

| Unit | Cells | Area | Macros | Worst slack |
|---|---|---|---|---|
| abt_fe | 72,542 | 43,057.1 | 12 | +1,079.0 |
| abt_dsc | 126,561 | 23,763.7 | 4 | +933.2 |
| abt_cube | 377,429 | 54,410.3 | 25 | +455.0 |
| abt_lod | 48,193 | 7,179.3 | 0 | +1,362.6 |
| abt_addr | 173,217 | 22,809.8 | 0 | +1,259.1 |
| abt_miss | 56,382 | 8,312.9 | 6 | +1,290.4 |
| abt_utlb | 23,980 | 3,545.1 | 0 | +1,653.5 |
| abt_decode | 199,975 | 22,828.2 | 0 | +740.3 |
| abt_filter | 462,694 | 57,115.9 | 2 | +463.7 |
| abt_ret | 3,819 | 611.3 | 0 | +1,276.9 |
| abt_fault | 6,437 | 1,383.9 | 2 | +1,377.5 |
| abt_regs | 10,992 | 1,325.7 | 0 | +1,059.8 |
| abt_tag | 175,524 | 23,356.2 | 0 | +498.2 |
| abt_fpfifo | 16,198 | 16,556.4 | 52 | +1,242.6 |
| abt_data | 79,912 | 23,052.8 | 48 | +923.5 |
| abt_tmu (whole block) | 2,014,497 | 332,157.7 | 151 | −229.8 |

The cube, LOD and addressing rows come from one set of runs of the committed
configuration on the same sources, which maps each unit flat with the flow's
speed ABC script and without resource sharing. The front end, register and miss
rows were run the same way on the final RTL, and the data store row on the RTL
with its last change. The other rows were run earlier, each on the unit as it
stood then. The tag stage, FIFO, data store and whole block were run with the
flow's hierarchical synthesis (`SYNTH_HIERARCHICAL=1`), which maps each kept
module on its own. Flat, the tag stage did not finish ABC in 45 minutes, and
the whole block took 126 minutes of ABC over 495 kept modules. No unit has a
failing path in its own run. The whole block has one, between the miss table
and the tag stage (see the known issues), so no timing exception is written and
no stage was added for timing. The filter before its rebuild did not finish
`make synth` (ABC stopped after 27 minutes at 14 GB), so its size before and
after is compared in Yosys word-level cells (`read_slang`, `proc`, `flatten`,
`opt -fast`, `wreduce`, `alumacc`, `stat` on `abt_filter_flat`): 95,446 cells
with 2,338 adders and 440 multipliers before, 10,885 cells with 588 adders and
276 multipliers after.

## Known issues

Each line is a failing test, a missed target, a check not run or a part not
yet built, with its reason. Failing tests are also in `dv/known_failures.txt`,
so CI runs them without failing on them.

- The whole block misses 3,125 ps before placement by 229.8 ps at the slow corner (`make synth SYNTH_HIERARCHICAL=1 SYNTH_MEMORY_MAX_BITS=16384`, 2,014,497 cells). All 2,048 failing endpoints are line-state flops of the four tag banks (total negative slack 290,665 ps), on one path: the miss table's refetch word through its SECDED decoder and the close and update selection to the line update that the miss table sends the tag stage. One gate on it takes 1,556 ps because it drives the update of every line before any buffer is placed, and each unit's own run timed this port only against its 781 ps budget. Registering the update in the tag stage would cut the path and add one cycle from a fill's last beat to READY (the isolated recovery figure would become about 592 against 600), and placement's buffering may close most of it, but neither was tried. This run is of the RTL as it stood before the later fixes to the front end, descriptor cache, data store, result return, fault manager, registers and miss close pick, because a run takes over three hours. The first two flat attempts did not finish ABC, the third stopped at the flow's final check on a shared control modport (since split per unit), and the fourth was stopped unfinished.
- The 16x anisotropic trilinear case takes 1,305 cycles from detection to its last result after one error and 1,572 after two (`top:test_ecc_rate:test_anisotropic_recovery`), against the architecture's estimate of about 811. The specification leaves this case outside the 600-cycle target. A count of the tag stage's and data store's cycles over that test (a monitor not kept in the tree) shows every pass split into exactly four sub-passes by the data-bank rule, so an 8-quad warp takes 1,024 sub-passes. The data bank of a texel is {y[1:0], x[2]}, and the four lanes, 16 texels apart, read the same banks of four different lines. The tag banks would allow about 3.1 sub-passes per pass, so no tag-bank mapping helps. A data-bank mapping that spreads such lanes while any 4x4 window still reads in one cycle needs its own design and was not attempted.
- The isolated recovery figure, 591 cycles, is only 9 cycles inside its 600-cycle target. A line's last fill beat reaches a data-store read in 2 cycles (`unit:cache:fill_to_read`). A write-to-read bypass that saves one cycle was built and measured at 590 cycles, but the data store with it missed 3,125 ps by 74 ps before placement (`make synth SYNTH_TOP=abt_data`), on the fill slot input that drives all 48 RAM macros unbuffered, so it was not taken.
- Two proofs of `make formal` are bounded. The front end's order and credits are proved to depths 16 and 18, which reach only the first warp, so slot reuse by later warps rests on the bound checkers in simulation. Their harness also drives its issue stall into the texel invalidate input, which the front end no longer reads, so these two checks never stall issue. A deeper and corrected version (credits to depth 28, through a slot's reuse) was written but not taken, because it came too late for a full CI run. The tag proofs inject no bit errors into the counts, and `tag_refcount.sby` drives one set with one tag. The miss table proof shows that no entry is lost or freed twice, not that every entry is freed in the end. That is checked in simulation only, by `unit:miss:close_starvation` and by the checker's bound of 257 closes that may start while an entry waits in CLOSE. A bounded-response proof under a fair environment passed against the round-robin close pick, but it is not in `make formal` (see the next item). It also needs a gap after each descriptor or sampler AR, because the specification gives table fetches priority over line fills on AR and limits them only to 16 outstanding of each kind.
- `top:test_fault_bursts:test_fill_records_in_arrival_order` fails and is listed. LINE_BUS records of fills whose last beats arrive a cycle or two apart enter the fault queue in the order the close engine picks their entries, not in the order the beats arrived, as the specification requires. A queue of bus closes in arrival order was built and passed this test and the miss, cache and fault tests, but with it the miss table proof (`miss.sby`) failed its induction step, and a harness extended for the queue did not finish within the time limit, so the change was taken back.
- A PENDING line whose state parity flips is not seen as PENDING by the tag stage's clear point, so a late fill could land on a reused slot. This needs two faults, which is outside the specification's fault model, as are both SECDED copies of a fill entry's slot failing at once.
- A quad whose descriptor prefetch failed pays one more full fetch latency at its own lookup, because a failed prefetch fills nothing.
- The injection tests find lines, FIFO entries, miss entries, TLB entries and descriptor-cache metadata through internal hierarchy names, so a rename breaks them (with an error, not silently). The prefetch test reaches into the L2 model's private beat driver to return the data the L2 held when it took the AR.
- One run of an earlier version of `top:test_soak:test_soak_fault_pressure` (seed 12345, 13 state-parity and 27 tag-parity flips) read REFETCH 2 with DATA_DBE 0 and STATE_PARITY 1. It was not reproduced after the stimulus changed. The soak tests now check that REFETCH never exceeds DATA_DBE plus STATE_PARITY and log the refetch AR cycles.
- Error counter saturation at 0xFFFF_FFFF, the wrap of the performance counters and COUNTER_CHANGED on a saturated counter are not tested, because they need about 2^32 events.
- The descriptor prefetch drops a hint equal to the last one it queued, even when that one has left the queue, which costs a prefetch but never a wrong result.
- The mutant draw treats `rewind` as data rather than control, may draw a line inside a reset branch, and draws only from `rtl/units`.
