# Abbeyleix-TMU

Abbeyleix-TMU is a texture mapping unit for one GPU shader cluster. The shader
sends each warp as eight quad beats with FP32 coordinates, and the block
returns one beat of four FP16 RGBA lanes per request beat, in order per warp.
Every quad goes down one in-order pipeline that turns coordinates into texel
footprints, looks them up in a 32 KiB ECC-protected texel cache that is
decoupled from its data store, and filters the texels. The block runs on one
clock (320 MHz target) with one synchronous active-low reset.

```
 request ─► FE ─► DSC ─► CUBE ─► LOD ─► ADDR ─► TAG ═► footprint FIFO ═► DATA ─► DEC ─► FLT ─► RET ─► result
 credits    ▲      │                             │ miss                   ▲ fill                 │   credits
            │      │ descriptor fetch            ▼                        │                      │ fault
            │      └───────────────────────► MISS ─► AXI AR ... AXI R ────┘                      ▼
            │                                  │ translate                                     FAULT
            │                                UTLB ◄─► MMU port                                   │
            └────────────────────────────── replay and cancel ◄──────────────────────────────────┘
                             REGS (APB, irq) controls and observes every unit
```

The ports, registers, memory layouts and every arithmetic step are specified in
`doc/interface.rst`. `doc/microarchitecture.rst` explains the units,
`doc/design_review.rst` keeps the review of the plan, and `model/` holds the
Murphi models of the cache line life cycle. Software sees the block through
`include/abt_tmu_regs.h`.

## Features

The features below run in the top-level tests against the reference model.

- Ops SAMPLE, SAMPLE_BIAS, SAMPLE_LOD and SAMPLE_GRAD on 2D, 2D array and cube views.
- Wrap, mirror, clamp to edge and clamp to border per axis, including 1x1 levels.
- LOD from quad derivatives or gradients, bias and clamp, 15 levels, nearest and linear mip filtering.
- Anisotropic filtering with 1 to 16 probes at the Vulkan probe positions.
- Cube face selection with seamless edges and corner averaging.
- Formats RGBA8, RGBA8 sRGB, RGB10A2, RG16F, RGBA16F, R32F and BC1 to BC5.
- 64-entry descriptor and sampler caches with validation and parity refetch.
- 32 KiB texel cache as 4 tag banks of 4 sets by 16 ways, reference-counted lines, and a 512-entry footprint FIFO.
- 128 line fills in flight plus a refetch entry, out-of-order and interleaved AXI returns.
- 32-entry micro-TLB for 4 KiB and 64 KiB pages with 8 walks and walk merging.
- SECDED on the data store, request RAM, footprint FIFO, reference counts and miss entries, parity on tags, line states and TLB entries, with refetch after a double-bit data error.
- A 64-entry fault queue, 16 park slots, and REPLAY and CANCEL by software.
- APB registers with error and performance counters and an interrupt.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and Python 3.11
with the packages in `dv/requirements.txt` (cocotb 2.1, pyuvm, cocotbext-axi,
cocotbext-apb and NumPy).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without the checkers |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit bench and top-level test, then one line `N passed, N failed` |
| `make model` | the Murphi models (needs the Debian package `rumur`, not run in CI) |
| `make mutants` | applies the 30 deliberate test bugs of `dv/mutants/mutants.md` to copies and runs their tests (27 killed, 2 waived as equivalent, 1 whose line is gone since the cube front changed) |

`.ci/run` installs the Python packages into `build/venv` and runs lint, elab,
the mutant rows of every unit except the tag stage, footprint FIFO and data
store, and test. A test that is listed in `dv/known_failures.txt` still runs and is
counted as failed, but it does not fail CI. Every other failure does.

The memory model is cocotbext-axi's sparse memory behind our own AXI read
responder, which adds fixed or random latency, returns bursts out of order
and interleaves beats of different IDs. AxiRam itself answers in order, so it
could not be used as the responder.

## Measured results

All figures come from `make test`, which prints them as `METRIC` lines; the
test that prints each one is named beside it. Targets are the customer's.

| Figure | Target | Measured | Test |
|---|---|---|---|
| RGBA8 bilinear, one 64x64 texture, 2,000 warps | 0.9 quads per clock | 0.95 | top:test_perf:test_bilinear_throughput |
| RGBA8 bilinear, 16 textures of 16x16, 2,000 warps | 0.9 quads per clock | 0.87 (missed) | top:test_perf:test_bilinear_throughput_16_textures |
| AXI R channel busy, minified trilinear, 256-cycle latency, 500 warps | 85% | 88.9% | top:test_perf:test_axi_read_utilisation |
| Worst error against the float64 equations, N = 1 to 16 | 1 code UNORM8, 2 ULP FP16 | 0.07 and 0.28 of the bound | top:test_review:test_accuracy_every_probe_count |
| Double-bit error on a resident line, warp latency from acceptance | 600 cycles | 337 | top:test_ecc:test_data_double_bit_resident |
| Double-bit error on a line filled for the same warp | 600 cycles | 606 (missed) | top:test_ecc:test_data_double_bit_fill |
| Single-bit errors at 1 in 1,000 and double-bit at 1 in 10,000 reads, 240 warps | no wrong result, 600 cycles | no wrong result, 613 cycles (missed) | top:test_ecc_rate:test_data_error_rate |
| Line fills in flight | 128 | 128 | top:test_ordering:test_fills_outstanding |

The accuracy figure is the model's own self-check over 3,000 random quads as
well (0.27 of the bound, `python -m model.selfcheck` in `dv/tb`). No synthesis
or layout has been run yet, so there is no timing, area or clock figure.

## Known issues

Each line is a failing test, a missed target or a part not yet built, with
its reason. The failing tests are also in `dv/known_failures.txt`, so CI runs
them without failing on them.

- `top:test_ecc:test_data_double_bit_fill` and `top:test_ecc_rate:test_data_error_rate`: a warp whose own new line is read with a double-bit error takes 606 and 613 cycles against the 600-cycle target. Two attempts were made (the plan's pipeline, then a short path through the cube front and the filter's corner stages, which saved 24 cycles). The remaining time is in the tag-to-AR path (11 cycles) and the fill-to-read path.
- The requirement gives no starting point for the 600 cycles. We measure from acceptance of beat 0 for isolated warps. With all 32 slots full of trilinear traffic a warp waits for the warps ahead of it and cannot meet it, so the starting point needs the customer's answer.
- RGBA8 bilinear over 16 small textures runs at 0.87 quads per clock against 0.9 (`top:test_perf:test_bilinear_throughput_16_textures` reports the figure and does not assert it). The cold descriptor and sampler fetches of 16 textures at 256 cycles each still cost about 2,000 cycles at the start, although the descriptor cache now keeps up to four of each in flight.
- `top:test_model_cases:test_invalidate_with_quad_stalled_at_tag`: a texel-cache invalidate waits for every quad to leave, so it never completes while a quad waits at the tag stage on a set whose every way is locked by an uncorrectable reference count. Reaching it needs 16 such errors in one set. Reset recovers.
- The RTL has not been run through `verible-verilog-format` (`make format`), because reformatting now would move lines that the mutant table names. It is hand-formatted in Verible's style.
- No `make synth` or `make pnr` yet. The RAM wrappers map to ASAP7 fakeram and fakeregfile macros under `ABT_ASAP7_MACROS`, but that mapping has not been synthesized, and no path has been timed at 320 MHz.
- No `make coverage` or `make formal` yet.
- The three mutant rows of the tag stage, footprint FIFO and data store (M03, M08, M24) are killed by `make mutants` but are not run in CI, because under those mutants every case of the cache bench runs to its time-out and one row takes over ten minutes.
- PERF_HITS counts cycles with at least one hit (up to four lines hit in one cycle), DATA_SBE counts once per retired entry rather than once per corrected word, and several META_ERROR events in one cycle count once, because each unit reports one pulse per counter and cycle.
- The FP32 adder and multiplier exist twice, once in the cube front and once in the filter.
- A double fault beyond the specification's fault model can still hang or lose a status: both SECDED copies of a fill entry's slot lost at once leave its line PENDING, and a quad that ends in DATA_ERROR reports that status even if another of its passes would have faulted.
- The descriptor cache's tags, valid bits and pin counts are flops without parity.
- The error-rate run covers 240 warps, not 2,000, to keep the suite short.
