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
| `make mutants` | applies the deliberate test bugs of `dv/mutants/mutants.md` to copies and runs their tests |

`.ci/run` installs the Python packages into `build/venv` and runs lint, elab
and test. A test that is listed in `dv/known_failures.txt` still runs and is
counted as failed, but it does not fail CI. Every other failure does.

The memory model is cocotbext-axi's sparse memory behind our own AXI read
responder, which adds fixed or random latency, returns bursts out of order
and interleaves beats of different IDs. AxiRam itself answers in order, so it
could not be used as the responder.

## Measured results

MEASURED_RESULTS

## Known issues

KNOWN_ISSUES
