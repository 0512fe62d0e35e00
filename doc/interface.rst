=================================
Abbeyleix-TMU interface and model
=================================

Abbeyleix-TMU (``abt_tmu``) samples textures for one shader cluster. A shader
sends a warp as eight quad beats, each with FP32 coordinates for four lanes, and
gets back one result beat per request beat with four lanes of FP16 RGBA and a
status. Texels are read from memory over an AXI4 read master through a 32 KiB
texel cache, virtual texture addresses are translated through a micro-TLB that
asks the GPU MMU, and software controls the block and reads its faults over APB.

This document defines what is seen at the ports and registers, and every
arithmetic step from request to result, exactly enough to write a bit-exact
reference model and its tests from it alone. The units behind the ports are
described in the microarchitecture document.

Clock and reset
===============

The block has one clock ``clk`` (320 MHz, 3.125 ns) and one synchronous
active-low reset ``rst_n``, which the integrator synchronizes to ``clk``. The
APB port runs on ``clk`` too, so there is a single clock domain and a single
reset domain. Every input is sampled at the rising edge of ``clk``, and every
output but ``prdata`` and ``pslverr`` changes only after it. Those two are
decoded from the APB inputs within the cycle, as given in the APB port table,
so their path from the APB inputs must fit the input delay, the decode and the
output delay into one cycle.

Reset clears all control state and drops every warp, fill, walk and fault record
in flight. RAM contents are not reset, but every valid bit is, and no RAM word is
read before it has been written after reset. The AXI slave and the MMU must be
reset together with the block, so no response to a request issued before the
reset can arrive after it.

The minimum reset is one cycle, in which ``rst_n`` is sampled low at one rising
edge of ``clk``. Every control flop resets synchronously on that edge, so a
longer reset has the same effect.

While ``rst_n`` is sampled low, no port accepts a transfer and every output is
held at the value in the table below. Inputs are ignored then, including
``res_credit`` pulses and APB accesses. An input is ignored only at an edge at
which ``rst_n`` is sampled low, so a ``res_credit`` pulse in the cycle in which
``rst_n`` is released is counted.

.. list-table:: Outputs while in reset
   :header-rows: 1
   :widths: 30 15 55

   * - Output
     - Value
     - Note
   * - ``req_credit``
     - 0
     - no request credit is returned
   * - ``res_valid``
     - 0
     - every other ``res_*`` output is 0
   * - ``m_axi_arvalid``, ``m_axi_rready``
     - 0
     - other AR outputs are 0
   * - ``mmu_req_valid``, ``mmu_rsp_ready``
     - 0
     -
   * - ``pready``, ``pslverr``, ``prdata``
     - 0
     - an APB access stalls until reset ends
   * - ``irq``
     - 0
     -

The first cycle after reset is the cycle that starts at the first rising edge
at which ``rst_n`` is sampled high. From that cycle on, ``m_axi_rready``,
``mmu_rsp_ready`` and ``pready`` are high, so an APB access, an R beat, an MMU
response or a ``res_credit`` pulse in that cycle is accepted. The 32 request
credits are returned as 32 ``req_credit`` pulses on consecutive cycles, the
first of them no later than the fourth cycle after reset. Result credits start
at zero and are whatever the shader returns after reset.

Shader request port
===================

The shader sends one quad per beat. A beat is transferred in every cycle in
which ``req_valid`` is high. There is no ready signal. The shader may send only
with a credit, as described under credits below, and the TMU accepts every beat
that is sent.

.. list-table:: Request port (shader to TMU)
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Width
     - Content
   * - ``req_valid``
     - 1
     - beat present in this cycle
   * - ``req_warp_id``
     - 6
     - shader warp id, opaque to the TMU and returned with each result
   * - ``req_beat``
     - 3
     - beat number 0 to 7 within the warp
   * - ``req_op``
     - 4
     - operation, see the op code table
   * - ``req_desc_index``
     - 16
     - texture descriptor index
   * - ``req_samp_index``
     - 12
     - sampler index
   * - ``req_lane_mask``
     - 4
     - active lanes, bit l for lane l
   * - ``req_coord_s``
     - 128
     - FP32 s per lane, lane l at ``[32*l +: 32]``
   * - ``req_coord_t``
     - 128
     - FP32 t per lane, same packing
   * - ``req_coord_r``
     - 128
     - FP32 r per lane (array layer for a 2D array view, z of the direction
       for a cube view, ignored for a 2D view)
   * - ``req_lod``
     - 128
     - FP32 per lane, the explicit LOD for SAMPLE_LOD or the bias for
       SAMPLE_BIAS, ignored by the other ops
   * - ``req_grad``
     - 768
     - FP32 gradients for SAMPLE_GRAD, lane l at ``[192*l +: 192]`` and within
       it component c at ``[32*c +: 32]`` in the order dsdx, dtdx, drdx, dsdy,
       dtdy, drdy, ignored by the other ops
   * - ``req_credit``
     - 1 (out)
     - one request credit is returned in each cycle it is high

The lanes of a quad form a 2x2 pixel block. Lane 0 is at (0, 0), lane 1 at
(1, 0), lane 2 at (0, 1) and lane 3 at (1, 1), where the first coordinate is
x.

A warp is exactly eight beats, sent with ``req_beat`` 0 to 7 in order. The
beats of one warp are not interleaved with the beats of another warp, but the
shader may leave idle cycles between them. Every beat of a warp carries the
same ``req_warp_id``. All other fields are taken per beat, so the beats of one
warp may use different ops, descriptors and samplers. A beat whose lane mask is
zero must still be sent. A sequence that breaks these rules is a protocol
violation with undefined results, and the testbench checks it with assertions.

.. list-table:: Op codes (``req_op``)
   :header-rows: 1
   :widths: 12 22 66

   * - Code
     - Name
     - Level of detail
   * - 0
     - SAMPLE
     - from the quad's coordinate differences
   * - 1
     - SAMPLE_BIAS
     - from the quad's coordinate differences, plus the per-lane bias in
       ``req_lod``
   * - 2
     - SAMPLE_LOD
     - the per-lane explicit LOD in ``req_lod``, no anisotropy
   * - 3
     - SAMPLE_GRAD
     - from the per-lane gradients in ``req_grad``
   * - 4 to 7
     - reserved
     - held for gather4 (GATHER4, GATHER4_LOD, GATHER4_GRAD and one spare)
   * - 8 to 11
     - reserved
     - held for depth compare (the four ops above with a reference value)
   * - 12 to 15
     - reserved
     - held for min/max reduction and image load

A reserved op code on a beat with a nonzero lane mask is an error. The beat
returns DESC_ERROR with a FAULT_DESC_INVALID record, and its descriptor and
sampler are not looked up.

Result port
===========

The TMU sends one result beat for every accepted request beat. A result beat is
transferred in every cycle in which ``res_valid`` is high, and the TMU sends one
only while it holds a result credit.

.. list-table:: Result port (TMU to shader)
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Width
     - Content
   * - ``res_valid``
     - 1
     - result beat present in this cycle
   * - ``res_warp_id``
     - 6
     - ``req_warp_id`` of the request beat
   * - ``res_beat``
     - 3
     - ``req_beat`` of the request beat
   * - ``res_lane_mask``
     - 4
     - ``req_lane_mask`` of the request beat
   * - ``res_status``
     - 3
     - status code, see the status table
   * - ``res_data``
     - 256
     - FP16 RGBA per lane, lane l at ``[64*l +: 64]``, and within it R at
       ``[15:0]``, G at ``[31:16]``, B at ``[47:32]`` and A at ``[63:48]``
   * - ``res_credit``
     - 1 (in)
     - the shader returns one result credit in each cycle it is high

A lane whose mask bit is clear carries zero in all four channels. A result
whose status is not OK carries zero in all 256 data bits, whatever the mask.
Zero is the FP16 value +0.0 (``0x0000``) in every channel.

.. list-table:: Status codes (``res_status``)
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - the result is the filtered value (or zero for a beat with an empty mask)
   * - 1
     - DESC_ERROR
     - the op, descriptor or sampler could not be used
   * - 2
     - BUS_ERROR
     - a line fill of the quad ended in SLVERR or DECERR
   * - 3
     - XLATE_FAULT
     - a line of the quad could not be translated, and the warp was not
       parked or was cancelled
   * - 4
     - DATA_ERROR
     - an uncorrectable error was found in data that the quad needed
   * - 5 to 7
     - reserved
     - never sent

When one quad meets more than one kind of error, its status is the first of
XLATE_FAULT, BUS_ERROR and DATA_ERROR in that order. DESC_ERROR is decided
before any texel is looked up, so it never meets the others.

Credits
=======

Request credits count warp slots. The shader keeps a request credit counter,
zero at reset, which is raised by every ``req_credit`` pulse and lowered by one
when the shader sends beat 0 of a warp. Beats 1 to 7 need no credit. The TMU
advertises its 32 warp slots after reset as described under reset above, and
returns one credit in the cycle after the result of beat 7 of a warp has been
sent (so the credit for a cancelled or faulted warp also returns with its beat
7 result). A credit that falls due while the reset credits are still being
returned follows them, so the pulses stay on consecutive cycles and none is
lost. Parked warps keep their slots and credits.

Result credits count the shader's result buffer entries. The TMU keeps a result
credit counter of 8 bits, zero at reset, which is raised by every ``res_credit``
pulse and lowered by one for every result beat sent. The shader may advertise at
most 255 credits in total, and returns one when it frees a buffer entry. Credits
may be advertised at any rate, including in the first cycle after reset. With
no result credit, results wait inside the block, and request beats keep being
accepted until all 32 warp slots are in use.

Results of one warp return in beat order. Results of different warps may
interleave and may overtake each other. Two warps that carry the same
``req_warp_id`` return in the order in which their beat 0 was accepted, because
no beat of a warp slot is issued while an older slot that has not yet returned
its beat 7 holds the same warp id.

Memory port
===========

The memory port is an AXI4 read master with 512-bit data, 40-bit physical
addresses and 8-bit IDs. It has no write channels. ARCACHE, ARPROT, ARLOCK and
ARQOS are not ports of the block and are tied by the integrator.

.. list-table:: AXI read channels
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Width
     - Use
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - 1, 1
     - AR handshake
   * - ``m_axi_arid``
     - 8
     - see the ARID map
   * - ``m_axi_araddr``
     - 40
     - physical byte address
   * - ``m_axi_arlen``
     - 8
     - 1 for a line fill or refetch, 0 for a descriptor or sampler fetch
   * - ``m_axi_arsize``
     - 3
     - always 6 (64 bytes)
   * - ``m_axi_arburst``
     - 2
     - always 1 (INCR)
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - 1, 1
     - R handshake, ``m_axi_rready`` is high in every cycle outside reset
   * - ``m_axi_rid``
     - 8
     - ID of the burst that the beat belongs to
   * - ``m_axi_rdata``
     - 512
     - beat data, byte n of the beat at ``[8*n +: 8]``
   * - ``m_axi_rresp``
     - 2
     - OKAY (0), EXOKAY (1), SLVERR (2) or DECERR (3)
   * - ``m_axi_rlast``
     - 1
     - last beat of the burst

.. list-table:: ARID map
   :header-rows: 1
   :widths: 18 82

   * - ARID
     - Request
   * - 0x00 to 0x7F
     - line fill from the miss entry with that number, at most one per ID
   * - 0x80
     - line refetch after an uncorrectable error, at most one outstanding
   * - 0x81 to 0xBF
     - never used
   * - 0xC0 to 0xCF
     - descriptor fetch k (0 to 15) at 0xC0 + k, at most one per ID
   * - 0xD0 to 0xDF
     - sampler fetch k (0 to 15) at 0xD0 + k, at most one per ID
   * - 0xE0 to 0xFF
     - never used

A line fill or refetch reads one 128-byte line with an ``araddr`` aligned to
128 bytes, so it never crosses a 4 KiB boundary. Beat 0 carries bytes 0 to 63
of the line and beat 1 bytes 64 to 127. A descriptor fetch reads the 64-byte
aligned block that contains the 32-byte descriptor at
``DESC_BASE + 32 * index``, and takes the descriptor from bits
``[256 * index[0] +: 256]`` of the beat. A sampler fetch reads the 64-byte
block that contains the 16-byte sampler at ``SAMP_BASE + 16 * index``, and
takes the sampler from bits ``[128 * index[1:0] +: 128]``. Descriptor and
sampler tables are at physical addresses and are not translated. Texture
addresses are 48-bit virtual addresses and are translated through the MMU port.

Up to 16 descriptor fetches and 16 sampler fetches are outstanding at a time.
A quad at the descriptor cache lookup fetches its missing entries. A quad that
waits for its descriptor also fetches its sampler, unless its descriptor entry
has already failed, and such a sampler is kept in the cache.

Fetches also start ahead of the quads, from prefetch hints. One cycle after the
front end accepts a beat that has an active lane and whose warp is not
cancelled, it passes the beat's descriptor and sampler index to the descriptor
cache. When both indices are below DESC_COUNT and SAMP_COUNT, the cache starts
the fetch of each of the two entries that is neither present nor being fetched,
as soon as a fetch ID is free and an entry that no quad holds can be replaced.
A quad's own fetch goes ahead of a prefetch. Up to four hints wait per cache, a
hint equal to the last one waiting in its cache is dropped, and so is a hint
that finds no room. A dropped hint costs only time.

A prefetch that fails validation or ends in SLVERR or DECERR fills no entry and
makes no fault record. The first quad that uses the index fetches it again and
makes the record, so a failed descriptor or sampler still gives one record per
quad as described under results. The failed prefetch leaves its index known to
later hints, which then start no fetch, until the entry is replaced. A bus error
on any descriptor or sampler fetch, a prefetch included, counts BUS_ERROR even
when no quad reports it.

The slave may return bursts of different IDs in any order and may interleave
their beats. Beats of one burst arrive in order, as AXI requires. The TMU counts
the beats of each burst itself, and ``m_axi_rlast`` is only checked by an
assertion. OKAY and EXOKAY are good responses. A SLVERR or DECERR on either
beat of a line fill makes the whole line an error line, and one on a descriptor
or sampler fetch fails that fetch. Data from a beat with an error response is
never used. An R beat whose ID has no burst outstanding is a protocol violation.

When more than one request is ready in a cycle, AR issues them in this
priority: the refetch, then a descriptor or sampler fetch, then line fills.
Descriptor fetches are presented before sampler fetches that are not yet
presented. The order among line fills is free.

MMU port
========

The MMU port carries page walks for the micro-TLB. A walk request is
transferred when ``mmu_req_valid`` and ``mmu_req_ready`` are both high, and a
response when ``mmu_rsp_valid`` and ``mmu_rsp_ready`` are both high. Once
``mmu_req_valid`` is high, it stays high with the same ``mmu_req_id`` and
``mmu_req_vpn`` until ``mmu_req_ready`` is high. ``mmu_rsp_ready`` is high in
every cycle outside reset.

.. list-table:: MMU port
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Width
     - Content
   * - ``mmu_req_valid``, ``mmu_req_ready``
     - 1, 1
     - request handshake
   * - ``mmu_req_id``
     - 3
     - walk id 0 to 7
   * - ``mmu_req_vpn``
     - 36
     - virtual page number at 4 KiB granularity, VA[47:12]
   * - ``mmu_rsp_valid``, ``mmu_rsp_ready``
     - 1, 1
     - response handshake
   * - ``mmu_rsp_id``
     - 3
     - walk id of the request answered
   * - ``mmu_rsp_ppn``
     - 28
     - physical page number at 4 KiB granularity, PA[39:12]
   * - ``mmu_rsp_page_size``
     - 1
     - 0 for a 4 KiB page, 1 for a 64 KiB page
   * - ``mmu_rsp_fault``
     - 2
     - 0 none, 1 not mapped, 2 permission, 3 bus error during the walk

Up to eight walks are outstanding, one per walk id. A walk id is used again only
after its response has been received. Responses may return in any order. A
response with a nonzero ``mmu_rsp_fault`` is a translation fault, whatever its
type, and its other fields are ignored. Faulting translations are never stored
in the micro-TLB.

For a 4 KiB page the physical address is ``{ppn, VA[11:0]}``. For a 64 KiB page
the low four bits of ``ppn`` are ignored and the physical address is
``{ppn[27:4], VA[15:0]}``.

The micro-TLB holds 32 translations. A 4 KiB entry matches when VA[47:12] is
equal, a 64 KiB entry when VA[47:16] is equal. When more than one entry matches,
the entry with the lowest index is used. A miss to a page whose walk is
outstanding, or has returned and is still answering its waiters, takes that
walk's answer, a fault included, and issues no walk of its own. Because the
page size is not known before the walk, walks are merged on VA[47:12], so two
misses to different 4 KiB pages of one 64 KiB page may issue two walks. Both
responses are stored, and the duplicate entry is harmless. The choice of the
entry to replace is free. A matching entry with bad parity is invalidated and
the lookup becomes a miss (TLB_PARITY is counted).

Control port and registers
==========================

The control port is an APB slave with a 4 KiB window of 32-bit registers.

.. list-table:: APB port
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Width
     - Use
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - APB control
   * - ``paddr``
     - 12
     - byte address, bits [1:0] are ignored
   * - ``pwdata``
     - 32
     - write data
   * - ``prdata``
     - 32
     - read data, from the setup phase of a read on, and zero otherwise,
       decoded within the cycle from ``psel``, ``pwrite`` and ``paddr``
   * - ``pready``
     - 1
     - high in every cycle outside reset, so every access takes two cycles
   * - ``pslverr``
     - 1
     - high in the access phase of an access to an unmapped address, decoded
       within the cycle from ``psel``, ``penable`` and ``paddr``
   * - ``irq``
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

A read of an unmapped address returns zero with ``pslverr`` and a write to one
is ignored with ``pslverr``. A write to a read-only register or field is
ignored without an error, and a read of a write-only register returns zero.
Reserved fields read zero. A register write takes effect in the cycle after the
access phase.

Access types are RO (read only), RW (read and write), WO (write only, reads
zero), W1S (write 1 to start, reads 1 while busy), W1C (write 1 to clear, reads zero) and
WC (any write clears the whole register).

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 24 8 54

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4142_5401
   * - 0x004
     - CTRL
     - RW
     - [0] ENABLE
   * - 0x008
     - STATUS
     - RO
     - [0] IDLE, [1] FAULTQ_NONEMPTY, [2] FAULTQ_OVERFLOW, [3] INV_BUSY
   * - 0x010
     - DESC_BASE_LO
     - RW
     - [31:6] descriptor table PA[31:6], [5:0] read zero
   * - 0x014
     - DESC_BASE_HI
     - RW
     - [7:0] descriptor table PA[39:32]
   * - 0x018
     - DESC_COUNT
     - RW
     - [16:0] number of descriptors
   * - 0x020
     - SAMP_BASE_LO
     - RW
     - [31:6] sampler table PA[31:6], [5:0] read zero
   * - 0x024
     - SAMP_BASE_HI
     - RW
     - [7:0] sampler table PA[39:32]
   * - 0x028
     - SAMP_COUNT
     - RW
     - [12:0] number of samplers
   * - 0x030
     - INVALIDATE
     - W1S
     - [0] TEXEL_CACHE, [1] DESC_CACHE, [2] TLB
   * - 0x040
     - IRQ_STATUS
     - RO
     - [0] FAULTQ_NONEMPTY, [1] COUNTER_CHANGED
   * - 0x044
     - IRQ_ENABLE
     - RW
     - [0] FAULTQ_NONEMPTY, [1] COUNTER_CHANGED
   * - 0x048
     - IRQ_CLEAR
     - W1C
     - [1] clears IRQ_STATUS.COUNTER_CHANGED
   * - 0x050
     - FAULTQ_STATUS
     - RO
     - [6:0] COUNT (0 to 64), [8] OVERFLOW
   * - 0x054
     - FAULTQ_POP
     - WO
     - [0] POP removes the head record, [1] CLEAR_OVERFLOW
   * - 0x058
     - FAULTQ_HEAD0
     - RO
     - head record, see the fault record table
   * - 0x05C
     - FAULTQ_HEAD1
     - RO
     - head record ADDRESS[31:0]
   * - 0x060
     - FAULTQ_HEAD2
     - RO
     - [15:0] head record ADDRESS[47:32], [31:16] DESC_INDEX
   * - 0x080
     - PARK_CMD
     - WO
     - [3:0] SLOT, [5:4] COMMAND (1 REPLAY, 2 CANCEL)
   * - 0x084
     - PARK_VALID
     - RO
     - [15:0] one bit per park slot that holds a warp
   * - 0x100 + 16k
     - PARK_INFO (k = 0 to 15)
     - RO
     - [4:0] WARP_SLOT, [10:5] WARP_ID, [13:11] RESUME_BEAT, [31] VALID
   * - 0x104 + 16k
     - PARK_ADDR_LO
     - RO
     - faulting line VA[31:0]
   * - 0x108 + 16k
     - PARK_ADDR_HI
     - RO
     - [15:0] faulting line VA[47:32]
   * - 0x200 + 4n
     - ERR_COUNT (n = 0 to 13)
     - WC
     - 32-bit saturating error counter n, see the counter table
   * - 0x280
     - COUNTER_IRQ_ENABLE
     - RW
     - [13:0] bit n enables counter n to set COUNTER_CHANGED
   * - 0x300
     - PERF_CYCLES
     - WC
     - rising edges of ``clk`` since reset or the last write
   * - 0x304
     - PERF_QUADS
     - WC
     - result beats sent
   * - 0x308
     - PERF_HITS
     - WC
     - lines that took a reference on a PENDING or READY line at lookup, up to
       four per sub-pass
   * - 0x30C
     - PERF_MISSES
     - WC
     - lines allocated at lookup and handed to the miss table
   * - 0x310
     - PERF_RBEATS
     - WC
     - R beats accepted on the memory port, for line fills, refetches and
       descriptor and sampler fetches alike

Every RW field and every counter resets to zero. Every address not in the table
is unmapped, including 0x10C + 16k. The performance counters are 32 bits and
wrap, and the error counters stop at 0xFFFF_FFFF. Every counter counts every
event. When several events of one counter happen in the same cycle, in one
unit or in several, the counter goes up by their number (four lines that hit
in one sub-pass raise PERF_HITS by four). A write of any value to a WC counter
clears it, and the events in the cycle of the write are counted after the
clear, so the counter then reads their number. PERF_CYCLES reads 0 in the
cycle after the edge that samples its write and in the cycle after the last
edge at which ``rst_n`` is sampled low, so the first read after reset returns
at least 1.

CTRL.ENABLE gates quad issue. While it is clear, request beats are still
accepted into free warp slots and credits are still advertised, but no quad is
issued, so the block fills up and waits. Clearing it stops issue after the quad
in progress, and quads already issued complete.

STATUS.IDLE is 1 when no warp slot is in use and no fill, refetch, walk,
descriptor fetch or sampler fetch is outstanding. A prefetch that is waiting to
start or in flight counts as outstanding. STATUS.FAULTQ_NONEMPTY and
STATUS.FAULTQ_OVERFLOW mirror FAULTQ_STATUS, and STATUS.INV_BUSY is the OR of
the three INVALIDATE bits.

DESC_COUNT and SAMP_COUNT bound the indices. A quad whose descriptor index is
not below DESC_COUNT, or whose sampler index is not below SAMP_COUNT, returns
DESC_ERROR. A new base or count applies to lookups after the write. Software
must invalidate the descriptor cache after it changes a base or a table entry,
because cached entries are not checked against memory.

Writing 1 to an INVALIDATE bit starts that invalidate, and the bit reads 1
until it is complete. Writing 1 to a bit that is already set has no further
effect. The descriptor cache invalidate stops quad issue and waits until no
quad is in flight between issue and result. It then starts no fetch and waits
until every descriptor and sampler fetch in flight, prefetches included, has
returned, drops what they return, clears every valid bit of the descriptor
cache and lets issue resume. Prefetch hints that arrive meanwhile wait in the
hint queues and start after the clear. The texel cache invalidate does
not stop issue and does not wait for quads upstream of the tag stage. The tag
stage stops taking sub-passes and making lookups, waits for its clear point
(see the texel cache clear point under errors), clears every line and count
at that point and then goes on. The TLB invalidate stops new walks, waits
for the outstanding walks to return, clears every TLB entry and lets walks
resume. Parked warps have no quad in flight, so they never hold up an
invalidate.

IRQ_STATUS.FAULTQ_NONEMPTY is 1 while the fault queue holds a record.
IRQ_STATUS.COUNTER_CHANGED is set when an error counter whose
COUNTER_IRQ_ENABLE bit is set is incremented (or would be, if it is saturated),
and stays set until it is cleared through IRQ_CLEAR. A set event and a clear in
the same cycle leave the bit set.

Fault queue
-----------

The fault queue holds up to 64 records in the order in which they were made.
FAULTQ_HEAD0 to FAULTQ_HEAD2 show the oldest record, and writing 1 to
FAULTQ_POP.POP removes it. A pop of an empty queue is ignored. When a record
is made while the queue holds 64, it is dropped, FAULTQ_STATUS.OVERFLOW is
set and ERR_COUNT 11 (FAULTQ_OVERFLOW) is incremented. OVERFLOW stays set until
it is cleared through FAULTQ_POP.CLEAR_OVERFLOW. A record made in the same
cycle as a pop of a full queue is kept.

.. list-table:: FAULTQ_HEAD0
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - [2:0]
     - TYPE
     - fault type
   * - [7:3]
     - WARP_SLOT
     - warp slot of the quad
   * - [10:8]
     - BEAT
     - beat of the quad
   * - [16:11]
     - WARP_ID
     - shader warp id of the quad
   * - [19:17]
     - STATUS
     - status of the quad's result, and XLATE_FAULT in every FAULT_XLATE
       record, parked or not
   * - [23:20]
     - PARK_SLOT
     - park slot, valid when PARKED is set
   * - [24]
     - PARKED
     - the warp was parked by this fault
   * - [30:25]
     - reserved
     - zero
   * - [31]
     - VALID
     - the queue is not empty, all other fields are zero when clear

.. list-table:: Fault types and record addresses
   :header-rows: 1
   :widths: 8 22 30 40

   * - Type
     - Name
     - Cause
     - ADDRESS
   * - 0
     - FAULT_DESC_INDEX
     - descriptor index not below DESC_COUNT
     - the descriptor index
   * - 1
     - FAULT_DESC_INVALID
     - descriptor failed validation, or reserved op
     - descriptor PA, or zero for a reserved op
   * - 2
     - FAULT_DESC_BUS
     - SLVERR or DECERR on the descriptor fetch
     - descriptor PA
   * - 3
     - FAULT_SAMP_INDEX
     - sampler index not below SAMP_COUNT
     - the sampler index
   * - 4
     - FAULT_SAMP_INVALID
     - sampler failed validation, or SLVERR or DECERR on its fetch
     - sampler PA
   * - 5
     - FAULT_LINE_BUS
     - SLVERR or DECERR on a line fill
     - line VA
   * - 6
     - FAULT_XLATE
     - translation fault on a line
     - line VA
   * - 7
     - FAULT_DATA
     - uncorrectable error in data the quad needed
     - line VA, or zero when the error was in the request RAM or the
       footprint FIFO

DESC_INDEX in FAULTQ_HEAD2 is the quad's descriptor index, or zero when the
error was in the request RAM. The descriptor PA is ``DESC_BASE + 32 * index``
and the sampler PA is ``SAMP_BASE + 16 * index``, both at the time of the
fetch.

A record is made by the unit that finds the error, in the cycle it finds it,
not when the result is sent:

* A quad rejected by the descriptor cache (types 0 to 4, and a reserved op)
  makes one record with its WARP_SLOT, BEAT, WARP_ID and DESC_INDEX.
* A line fill that ends with SLVERR or DECERR makes one FAULT_LINE_BUS record
  when its second beat arrives, however many quads use the line. STATUS is
  BUS_ERROR. WARP_SLOT,
  BEAT, WARP_ID and DESC_INDEX are zero, because a fill belongs to a line and
  not to one quad. Every quad that uses the line returns BUS_ERROR. A later fill
  of the same line makes a record of its own.
* A translation fault makes one FAULT_XLATE record when the faulted beat
  reaches result return. PARKED is set when the warp was parked, and then no
  result is sent for that beat. When no park slot was free, PARKED is clear and
  the beat returns XLATE_FAULT. ADDRESS, and PARK_ADDR for a parked warp,
  name the first faulting line of the quad in pass order and, within a pass,
  in texel order. The beats of a cancelled warp that return
  XLATE_FAULT make no record, because their fault was recorded when the warp
  was parked. Beats of a parked warp that were already in flight are dropped
  and make no FAULT_XLATE record. A record that the descriptor cache made for
  such a beat before it was dropped stays in the queue, and the beat makes its
  records again when it is replayed.
* An uncorrectable error makes one FAULT_DATA record for the quad that returns
  DATA_ERROR, with the quad's identity.

The records of one unit enter the queue in the order in which that unit found
the errors. Records from different units are not ordered against each other or
against the results. When several arrive in one cycle they enter in the order
translation fault, request RAM, descriptor cache, fill engine, data store.

Park slots
----------

PARK_VALID and the PARK_INFO registers show the parked warps. WARP_SLOT is the
warp slot, WARP_ID the shader warp id, RESUME_BEAT the beat that faulted, and
the address registers hold the line VA that faulted. The registers of a park
slot that holds no warp read zero. A park slot is freed when the command
written to it has been carried out.

Writing PARK_CMD with COMMAND REPLAY (1) or CANCEL (2) hands the parked warp in
SLOT back to the front end. A command to a slot that holds no warp, a COMMAND
of 0 or 3, and a second command to a slot whose first command is still waiting
are ignored. The command waits until the warp has no quad in flight, and is
then carried out as described under fault parking.

.. list-table:: Error counters (ERR_COUNT n at 0x200 + 4n)
   :header-rows: 1
   :widths: 6 22 72

   * - n
     - Name
     - Incremented once for every
   * - 0
     - DATA_SBE
     - corrected 64-bit data-store word read for a footprint FIFO entry that
       retires with its data. The data store reads and checks both words of
       every bank row the entry uses, so a corrected word that holds none of
       the entry's texels counts too (up to 16 per entry)
   * - 1
     - DATA_DBE
     - footprint FIFO head check that found one or more uncorrectable
       data-store words and refetches the line or ends the quad
   * - 2
     - TAG_PARITY
     - line lookup that found a way of its set with bad tag, valid or state
       parity (one per line, up to four per sub-pass), and failing head check
       whose failing line has bad tag parity and may need its tag, as given
       under Data store errors
   * - 3
     - STATE_PARITY
     - line of a failing footprint FIFO head check found with bad state
       parity (up to four per check)
   * - 4
     - TLB_PARITY
     - TLB lookup whose lowest-numbered matching entry has bad parity, so
       that the lookup walks instead
   * - 5
     - DESC_PARITY
     - descriptor, sampler or level-table payload word found with bad parity
       (each word of a lookup counts), border colour copy found with bad
       parity, and descriptor or sampler entry whose tag and valid bit fail
       their parity
   * - 6
     - FIFO_DBE
     - footprint FIFO entry retired with an uncorrectable payload word or
       with both copies of a side word lost, and every entry retired with a
       side word taken from its second copy (an entry can count twice)
   * - 7
     - REQ_DBE
     - request beat read from the request RAM with an uncorrectable word
   * - 8
     - BUS_ERROR
     - burst (line fill, refetch, descriptor or sampler fetch) with SLVERR or
       DECERR on any beat, once per burst. A line fill or refetch that drops
       its beats because its miss entry is uncorrectable counts META_ERROR
       instead
   * - 9
     - XLATE_FAULT
     - walk response with a nonzero fault, once per walk however many
       requests wait on it
   * - 10
     - DESC_ERROR
     - result beat sent with status DESC_ERROR
   * - 11
     - FAULTQ_OVERFLOW
     - fault record dropped because the queue was full
   * - 12
     - REFETCH
     - line refetch that marked its line PENDING (a refetch that loses its
       own request word before that is not counted). Only a double-bit error
       or a bad state found by a head check starts a refetch that fetches, and
       a translation-faulted ERROR line with a bad tag starts one that closes
       with the data flag (see the refetch causes)
   * - 13
     - META_ERROR
     - line whose reference count is first found uncorrectable since the last
       clear point (up to 64 in one lookup, counted over the following cycles),
       or miss entry found uncorrectable, once per entry: its word when it
       is picked to translate, its slot reference or page at AR issue, its
       slot reference at its first R beat, its word or slot reference when it
       closes after a translation fault or bus error, and the refetch entry's
       request word, and descriptor or sampler pin count first found
       uncorrectable

Textures in memory
==================

Descriptor
----------

A texture descriptor is 256 bits, stored little-endian, with bit 0 the least
significant bit of its first byte.

.. list-table:: Texture descriptor
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Content
   * - [47:0]
     - base
     - virtual address of level 0 of layer 0, 128-byte aligned
   * - [51:48]
     - format
     - format code, see the format table
   * - [52]
     - srgb
     - RGB channels are sRGB encoded
   * - [54:53]
     - view
     - 0 VIEW_2D, 1 VIEW_2D_ARRAY, 2 VIEW_CUBE, 3 reserved for 3D
   * - [55]
     - valid
     - must be 1
   * - [69:56]
     - width_m1
     - width W of level 0, minus 1
   * - [83:70]
     - height_m1
     - height H of level 0, minus 1
   * - [94:84]
     - layers_m1
     - number of layers, minus 1
   * - [98:95]
     - levels_m1
     - number of mip levels, minus 1
   * - [255:99]
     - reserved
     - must be zero

A descriptor is valid when all of these hold:

* valid is 1 and every reserved bit is 0,
* format is 0 to 12,
* srgb is 0 unless format is RGBA8, BC1, BC2, BC3 or BC7,
* view is 0, 1 or 2,
* base[6:0] is 0,
* levels_m1 + 1 is at most floor(log2(max(W, H))) + 1,
* for VIEW_2D, layers_m1 is 0,
* for VIEW_CUBE, W equals H and layers_m1 is 5.

A descriptor that fails any rule, or whose fetch ends in SLVERR or DECERR, is
not used. Its failure is kept in the descriptor cache like a valid entry, so
later quads with the same index return DESC_ERROR without a new fetch until the
entry is replaced or the descriptor cache is invalidated.

.. list-table:: Formats
   :header-rows: 1
   :widths: 8 16 12 64

   * - Code
     - Name
     - Texel
     - Channels
   * - 0
     - RGBA8
     - 32 bits
     - R [7:0], G [15:8], B [23:16], A [31:24], UNORM (sRGB allowed)
   * - 1
     - RGB10A2
     - 32 bits
     - R [9:0], G [19:10], B [29:20], A [31:30], UNORM
   * - 2
     - RG16F
     - 32 bits
     - R [15:0], G [31:16], FP16
   * - 3
     - RGBA16F
     - 64 bits
     - R [15:0], G [31:16], B [47:32], A [63:48], FP16
   * - 4
     - R32F
     - 32 bits
     - R [31:0], FP32
   * - 5
     - BC1
     - 8-byte block
     - RGB with 1-bit alpha (sRGB allowed)
   * - 6
     - BC2
     - 16-byte block
     - RGB with explicit 4-bit alpha (sRGB allowed)
   * - 7
     - BC3
     - 16-byte block
     - RGB with interpolated alpha (sRGB allowed)
   * - 8
     - BC4
     - 8-byte block
     - R, UNORM
   * - 9
     - BC5
     - 16-byte block
     - R and G, UNORM
   * - 10
     - BC6H_UF16
     - 16-byte block
     - RGB, unsigned FP16
   * - 11
     - BC6H_SF16
     - 16-byte block
     - RGB, signed FP16
   * - 12
     - BC7
     - 16-byte block
     - RGBA (sRGB allowed)
   * - 13 to 15
     - reserved
     -
     - invalid

Texel bit fields are taken from the texel's bytes read as one little-endian
word.

Sampler
-------

A sampler is 128 bits, stored little-endian like a descriptor.

.. list-table:: Sampler
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Content
   * - [0]
     - mag_linear
     - magnification filter, 0 nearest, 1 linear
   * - [1]
     - min_linear
     - minification filter, 0 nearest, 1 linear
   * - [3:2]
     - mip_mode
     - 0 MIP_NONE (level 0 only), 1 MIP_NEAREST, 2 MIP_LINEAR, 3 invalid
   * - [5:4]
     - address_u
     - 0 ADDR_WRAP, 1 ADDR_MIRROR, 2 ADDR_CLAMP (to edge), 3 ADDR_BORDER
   * - [7:6]
     - address_v
     - as address_u
   * - [9:8]
     - address_w
     - as address_u, held for 3D views and unused by the others
   * - [14:10]
     - max_aniso
     - maximum anisotropy, 1 to 16
   * - [15]
     - valid
     - must be 1
   * - [31:16]
     - lod_bias
     - signed Q8.8
   * - [43:32]
     - min_lod
     - unsigned Q4.8
   * - [55:44]
     - max_lod
     - unsigned Q4.8
   * - [63:56]
     - reserved
     - must be zero
   * - [127:64]
     - border
     - FP16 border colour, R [79:64], G [95:80], B [111:96], A [127:112]

A sampler is valid when valid is 1, mip_mode is not 3, max_aniso is 1 to 16,
min_lod is not above max_lod and the reserved bits are zero. A sampler that
fails, or whose fetch ends in SLVERR or DECERR, is kept as a failed entry in the
same way as a descriptor. For a VIEW_CUBE texture the address modes are ignored
and the faces are joined seamlessly.

Levels, layers and tiles
------------------------

Level l of a texture is ``W_l = max(1, W >> l)`` texels wide and
``H_l = max(1, H >> l)`` high. A level is stored as tiles of 128 bytes, one
tile per cache line, and its tiles are stored row by row. Each format has its
own tile, measured in texels for uncompressed formats and in 4x4 blocks for BC
formats.

.. list-table:: Tiles
   :header-rows: 1
   :widths: 30 18 52

   * - Formats
     - Tile
     - Byte offset in the line
   * - RGBA8, RGB10A2, RG16F, R32F
     - 8x4 texels
     - ``4 * (8 * y + x)``
   * - RGBA16F
     - 4x4 texels
     - ``8 * (4 * y + x)``
   * - BC1, BC4
     - 4x4 blocks
     - ``8 * (4 * by + bx)``
   * - BC2, BC3, BC5, BC6H, BC7
     - 4x2 blocks
     - ``16 * (4 * by + bx)``

Here x and y are the texel position within the tile and bx and by the block
position within the tile. Byte o of a line is held in data store bank
``o[6:4]``, in 64-bit word ``o[3]`` of that bank's row, so AXI beat 0 writes
banks 0 to 3 and beat 1 banks 4 to 7. For 32-bit texels the bank is
{y[1:0], x[2]} and the word x[1], which lets any 4x4 texel window be read in
one cycle. For a BC format, texel (X, Y) of a level is in block
``(X >> 2, Y >> 2)`` at position ``(X & 3, Y & 3)`` within the block, and the
level is ``BW_l = ceil(W_l / 4)`` blocks wide and ``BH_l = ceil(H_l / 4)`` high.

With a tile of ``tw`` by ``th`` texels or blocks, level l has
``TX_l = ceil(W_l / tw)`` tiles per row (``ceil(BW_l / tw)`` for BC) and
``TY_l`` rows of tiles likewise, and its size is ``128 * TX_l * TY_l`` bytes.
Level 0 starts at offset 0, and level l + 1 starts where level l ends. The
layer stride is the sum of the sizes of all levels of the texture, and layer k
starts at ``base + k * stride``. The faces of a cube are layers 0 to 5 in the
order +X, -X, +Y, -Y, +Z, -Z. Tile (tx, ty) of level l of layer k is the line
at virtual address

::

   base + k * stride + offset(l) + 128 * (ty * TX_l + tx)

Address arithmetic is modulo 2^48. Level offsets and the stride fit in 26 bits
of 128-byte units for every valid descriptor.

For example, a 20x10 RGBA8 texture with three levels has levels of 20x10, 10x5
and 5x2 texels, with 3x3, 2x2 and 1x1 tiles, so its levels start at byte 0,
1152 and 1664 and its layer stride is 1792 bytes.

Sampling arithmetic
===================

This section defines a result bit for bit. The model must compute exactly these
steps. Integers are exact and unbounded unless a width is given, ``>>`` on a
signed value is a floor shift, ``mod`` returns a value with the sign of the
divisor, and ``sat16(x)`` clamps x to the signed 16-bit range
[-32768, 32767].

Floating-point conventions
--------------------------

Every floating-point operation below is a single IEEE binary32 add, subtract or
multiply, rounded to nearest even (RNE), with no fused operations. Denormal
operands are read as zero of the same sign, and a denormal result is replaced by
zero of the same sign (FTZ). Tininess is detected after rounding, so a result
that rounds up to the smallest normal number is kept. A NaN result is the quiet NaN ``0x7FC0_0000``. A
multiplication by 0.5 or by a power of two from a table is such an operation
too, so it can flush to zero. In the pseudo-code, ``+``, ``-`` and ``*`` on
FP32 values mean these operations, evaluated in the order written with
parentheses, and negation only flips the sign bit.

Every FP32 input from the request port (coordinates, ``req_lod`` and
gradients) is cleaned before use: a denormal becomes zero of the same sign and
a NaN becomes +0.0. Infinities are kept and handled where each step says.

Two functions turn FP32 values into fixed point exactly, without FP rounding:

* ``fix(v, n) = floor(v * 2^n)`` as an integer, computed from the sign,
  exponent and mantissa of v, with ``+inf`` and ``-inf`` as unbounded values
  that every later clamp resolves,
* ``q88(v) = sat16(fix(v, 8))``, a signed Q8.8 value.

Derivatives
-----------

SAMPLE and SAMPLE_BIAS take coarse derivatives from the quad, the same for all
four lanes. For each of the coordinates c in s, t and r::

   dcdx = c[lane 1] - c[lane 0]
   dcdy = c[lane 2] - c[lane 0]

The coordinates of every lane are used, whether or not the lane is in the mask.
SAMPLE_GRAD takes each lane's own six gradients from ``req_grad``. SAMPLE_LOD
takes no derivatives. Wherever a derivative or a face-space derivative is NaN
(for example ``inf - inf``), it is replaced by +0.0 before the next step uses
it.

For VIEW_2D and VIEW_2D_ARRAY views the normalized coordinates of a lane are
(s, t) and its derivatives are (dsdx, dtdx) and (dsdy, dtdy). The r
derivatives are not used. For VIEW_CUBE they come from the cube front below.

Cube face selection
-------------------

For a cube view each lane's direction is (x, y, z) = (s, t, r) after cleaning.
If any component is infinite, each infinite component is replaced by +1.0 or
-1.0 with its sign, each finite component by +0.0, and the face-space
derivatives of the lane are zero.

The major axis is the component with the largest magnitude. Ties go to z over
y, and y over x::

   if |z| >= |y| and |z| >= |x|:  axis z
   elif |y| >= |x|:               axis y
   else:                          axis x

The face is the positive face of the axis when the component's sign bit is
clear, otherwise the negative face. Each face takes sc, tc and the major
magnitude m from the direction, and the same expressions applied to a
derivative vector (dx, dy, dz) give dsc, dtc and dm.

.. list-table:: Cube faces
   :header-rows: 1
   :widths: 10 10 15 15 15

   * - Face
     - Layer
     - sc
     - tc
     - m
   * - +X
     - 0
     - -z
     - -y
     - +x
   * - -X
     - 1
     - +z
     - -y
     - -x
   * - +Y
     - 2
     - +x
     - +z
     - +y
   * - -Y
     - 3
     - +x
     - -z
     - -y
   * - +Z
     - 4
     - +x
     - -y
     - +z
   * - -Z
     - 5
     - -x
     - -y
     - -z

The reciprocal of m is taken from a 128-entry table and refined by two
Newton-Raphson steps. Write m as ``2^E * x`` with x in [1, 2), and let k be
bits [22:16] of m's mantissa::

   T_rcp[k] = floor(65536 / (1 + (2k + 1) / 256) + 1/2) / 65536     k = 0..127
   y0 = T_rcp[k]
   y1 = y0 * (2.0 - x * y0)
   y2 = y1 * (2.0 - x * y1)
   q  = y2 * 2^-E

The last step only changes the exponent, and it flushes to zero when the result
is below the normal range. When m is zero, q is not formed, the face
coordinates are 0.5 and the face-space derivatives are zero.

Face coordinates and face-space derivatives are then, for d in x and y::

   a = sc * q
   b = tc * q
   s_face = (a + 1.0) * 0.5
   t_face = (b + 1.0) * 0.5
   dsd = (q * (dsc_d - a * dm_d)) * 0.5
   dtd = (q * (dtc_d - b * dm_d)) * 0.5

For SAMPLE and SAMPLE_BIAS, ``(dx, dy, dz)`` are the quad's direction
differences (dsdx, dtdx, drdx) and (dsdy, dtdy, drdy), and for SAMPLE_GRAD the
lane's own gradients in the same order. The lane continues with (s_face,
t_face) as its coordinates, (dsx, dtx) and (dsy, dty) as its derivatives, the
face as its layer and the face size W = H as its level 0 size. Because every
lane chooses its own face, the lanes of a quad can have different derivatives.

Level of detail
---------------

The level of detail is computed per lane in signed Q8.8. The log2 of an FP32
value v uses a 128-entry table on the mantissa::

   T_log[k] = floor(256 * log2(1 + k / 128) + 1/2)      k = 0..127
   L(v) = -32768                    if v is zero
        = 32767                     if v is infinite
        = 256 * E + T_log[k]        otherwise, |v| = 2^E * (1 + f), k = f's top 7 bits

The table holds 0 at k = 0, so the log2 of a power of two is exact. With W0 and
H0 the width and height of level 0 as FP32 values::

   lux = sat16(L(dsdx) + L(W0))      lvx = sat16(L(dtdx) + L(H0))
   luy = sat16(L(dsdy) + L(W0))      lvy = sat16(L(dtdy) + L(H0))
   lx = max(lux, lvx)                ly = max(luy, lvy)

This is the ``max(|du/dx|, |dv/dx|)`` approximation of rho that the Vulkan
specification allows in section "Scale Factor Operation, Level-of-Detail
Operation and Image Level(s) Selection". The major axis is x when
``lx >= ly`` and y otherwise, and ``lmax`` and ``lmin`` are the larger and
smaller of the two. The anisotropy and probe count follow from a 16-entry table::

   LOGK[n] = L(n)                                        n = 1..16
           = 0, 256, 406, 512, 594, 662, 719, 768,
             812, 850, 886, 918, 947, 975, 1000, 1024
   leta = min(lmax - lmin, LOGK[max_aniso])
   N    = the smallest n in 1..16 with LOGK[n] >= leta
   lambda_base = sat16(lmax - leta)

For SAMPLE_LOD, ``lambda_base = q88(lod)`` and N is 1. The bias and clamp
follow, with the shader's bias only for SAMPLE_BIAS::

   shader_bias = q88(lod) for SAMPLE_BIAS, else 0
   lambda1 = sat16(lambda_base + lod_bias + shader_bias)
   lambda  = min(max(lambda1, min_lod), max_lod)

The lane is magnified when ``lambda <= 0``, and then uses mag_linear,
otherwise min_linear. With ``q = levels_m1`` the levels are chosen by the
sampler's mip mode::

   MIP_NONE:     level = 0, blend = 0
   MIP_NEAREST:  d = min(max(lambda, 0), 256 * q)
                 level = (d + 127) >> 8, blend = 0
   MIP_LINEAR:   d = min(max(lambda, 0), 256 * q)
                 level = d >> 8, frac = d & 255, blend = (frac != 0)

MIP_NEAREST rounds d + 0.5 up and subtracts one, so a fraction of exactly one
half stays on the finer level. With blend set, the lane reads the fine level
``level`` and the coarse level ``level + 1`` and blends them with the 8-bit
``frac``.

Example: a lane of a SAMPLE quad on a 256x256 texture with s differences of
1/64 along x and 1/256 along y, no t change, gives ``lx = 512`` and
``ly = 0``. With max_aniso 16, leta is 512 and N is 4, and lambda_base is 0,
so four probes are taken on level 0.

Probes and passes
-----------------

A lane with N probes samples at N positions along its major axis. The probe
offsets come from a table with 16 fraction bits::

   P[N][i] = floor(65536 * (i / (N + 1) - 1/2) + 1/2) / 65536   i = 1..N

The table is computed exactly with integers. The
probes move the lane's coordinates along its major-axis derivative (ds, dt),
which is (dsdx, dtdx) for x and (dsdy, dtdy) for y. The move is made in fixed
point after the first reduction described under texel coordinates, so probe i
of the lane's s axis is::

   O_s = floor(P[N][i] * ds * 2^24)       exact, 0 when ds is zero or infinite
   S_i = reduce(reduce(fix(s, 24)) + O_s)

and t likewise with dt. For N = 1, and for SAMPLE_LOD, P is 0 and the single
probe is at (s, t).

The hardware runs a quad as passes. With Nq the largest N of the quad's active
lanes, the quad has a fine pass for every i from 1 to Nq, and a coarse pass for
each i as well when any active lane has blend set. The passes run in probe
order, and the coarse pass of probe i follows its fine pass (fine 1, coarse 1,
fine 2, coarse 2 and so on). Within a pass the texels are ordered by lane, and
within a lane as T00, T10, T01, T11. Every texel of a linear footprint is looked
up and read, even when its weight is zero, so a fault or bus error on the line
of a zero-weight texel still sets the quad's status. Lane l takes part in the
passes of probe i only when ``i <= N_l``, and in the coarse ones only when its
own blend is set. Each lane uses its own level, fraction and probes. The pass
structure does not change any value, and the model can compute each lane on its
own.

Texel coordinates
-----------------

For one probe at one level l, of size W_l by H_l (the face size at level l for
a cube), each axis is reduced by the sampler's address mode and turned into a
texel coordinate with 8 sub-texel bits. The reduction of a fixed-point value S
with 24 fraction bits is, for s with address_u (t uses address_v and H_l)::

   WRAP:           reduce(S) = S mod 2^24              (0 for an infinity)
   MIRROR:         reduce(S) = S mod 2^25              (0 for an infinity)
   CLAMP, BORDER:  reduce(S) = min(max(S, -2^25), 3 * 2^24)
   cube:           reduce(S) = min(max(S, 0), 2^24 - 1)

It is applied to the coordinate and again after the probe offset, as given
under probes. The result S_i is scaled to the level::

   U = (S_i * W_l) >> 16

For a nearest lane the texel column is ``i = U >> 8``. For a linear lane::

   U1 = U - 128
   i0 = U1 >> 8,  i1 = i0 + 1,  alpha = U1 & 255

Every column index is then mapped by the address mode, with W = W_l::

   WRAP:    i mod W
   MIRROR:  n = i mod 2W,  n if n < W, else 2W - 1 - n
   CLAMP:   min(max(i, 0), W - 1)
   BORDER:  i if 0 <= i < W, else the texel is a border texel
   cube:    i if 0 <= i < W, else the seam mapping below

Rows j0, j1 and beta come from t, H_l and address_v in the same way. A texel is
a border texel when its column or its row is outside the level under BORDER.

Example: for a 1x1 level under WRAP, s = 0.5 gives U = 128, U1 = 0, i0 = 0,
alpha = 0, and s = 0.0 gives U1 = -128, i0 = -1, alpha = 128. Both columns map
to 0 in both cases, so the result is texel 0 whatever the weights. Under
MIRROR, s = 1.25 gives S_i = 1.25 * 2^24 and U = 320 on a 1x1 level, so
i0 = 0 and alpha = 192, and column 1 maps back to 0.

For a VIEW_2D_ARRAY texture the layer of a lane is
``min(max(floor(r + 1/2), 0), layers_m1)``, evaluated exactly on the cleaned
FP32 value r (an infinity clamps). For VIEW_2D it is 0, and for VIEW_CUBE it is
the face. The layer is the same for every probe and level of the lane.

Cube seams and corners
----------------------

On a cube face a linear footprint can reach one texel past an edge. A texel
with exactly one index outside [0, W - 1] is read from the neighbouring face.
In the table, k is the index that stays inside the face (the row for the left
and right edges, the column for the top and bottom edges).

.. list-table:: Cube seam mapping
   :header-rows: 1
   :widths: 10 16 16 16 16

   * - Face
     - i = -1
     - i = W
     - j = -1
     - j = W
   * - +X
     - +Z (W-1, k)
     - -Z (0, k)
     - +Y (W-1, W-1-k)
     - -Y (W-1, k)
   * - -X
     - -Z (W-1, k)
     - +Z (0, k)
     - +Y (0, k)
     - -Y (0, W-1-k)
   * - +Y
     - -X (k, 0)
     - +X (W-1-k, 0)
     - -Z (W-1-k, 0)
     - +Z (k, 0)
   * - -Y
     - -X (W-1-k, W-1)
     - +X (k, W-1)
     - +Z (k, W-1)
     - -Z (W-1-k, W-1)
   * - +Z
     - -X (W-1, k)
     - +X (0, k)
     - +Y (k, W-1)
     - -Y (k, 0)
   * - -Z
     - +X (W-1, k)
     - -X (0, k)
     - +Y (W-1-k, 0)
     - -Y (W-1-k, W-1)

A texel with both indices outside the face is a corner texel. Its value is the
average of the three texels that meet at that corner of the cube: the face's
own corner texel at the clamped indices (T_own), the neighbour across the
column edge at the clamped row (T_col), and the neighbour across the row edge
at the clamped column (T_row). These are always the other three texels of the
footprint, and the filter folds the average into their weights exactly, as
given under filtering. On a 1x1 face every texel of a linear footprint except
the face's own is a seam or corner texel.

Texel conversion
----------------

Decode turns each texel into four channels R, G, B and A. A finite channel is
an exact value ``x = s * m * 2^e`` with a sign s, an unsigned integer
significand m and an integer exponent e, and the filter multiplies m exactly.
Every channel also has a denominator D. A UNORM channel enters as its integer
code with ``D = 2^n - 1``, and the filter divides by D once at the end, so no
UNORM quotient is ever rounded. Float channels have D = 1.

.. list-table:: Channel values
   :header-rows: 1
   :widths: 26 20 38 16

   * - Format
     - Channels
     - x
     - D
   * - RGBA8, BC1 to BC5, BC7
     - R, G, B, A
     - the 8-bit code v
     - 255
   * - RGBA8, BC1 to BC3, BC7 with srgb
     - R, G, B
     - S[v]
     - 1
   * - RGB10A2
     - R, G, B
     - the 10-bit code v
     - 1023
   * - RGB10A2
     - A
     - the 2-bit code v
     - 3
   * - RG16F, RGBA16F
     - the channels it has
     - the FP16 value
     - 1
   * - BC6H_UF16, BC6H_SF16
     - R, G, B
     - the decoded FP16 value
     - 1
   * - R32F
     - R
     - the FP32 value, as below
     - 1

Channels a format lacks are G = 0, B = 0 and A = 1, each with D = 1. BC4 and
BC5 produce their missing channels as 8-bit codes (0 for G and B, 255 for A),
so they take the first row. With srgb set, alpha stays UNORM and takes the
first row too.

The sRGB table holds the linear value of each code rounded to 13 significant
bits::

   f(c) = c / 12.92                         for c <= 0.04045
        = ((c + 0.055) / 1.055) ^ 2.4       otherwise
   S[0] = 0
   S[v] = floor(f(v / 255) * 2^(12 - E) + 1/2) * 2^(E - 12)    v = 1..255

where ``E = floor(log2 f(v / 255))``. No entry lies near a rounding tie, so a
float64 evaluation of f gives the same table. Every entry is within 2^-13.1 of
f(v / 255) relative to it, and ``S[255] = 1``.

An FP16 channel is its exact value, denormals included, with m below 2^11.
Infinities stay infinities and a NaN stays a NaN.

An R32F texel is read as zero of its sign when it is zero or denormal, as a NaN
when it is a NaN, and as an infinity of its sign when its magnitude is 2^16 or
more, infinities included. Any other R32F texel is its exact value with its
24-bit significand as m. Products of very small R32F values are truncated in
the filter, as given under filtering.

Decode hands each channel to the filter as a sign, a 13-bit significand, a
signed exponent and two flags for infinity and NaN. An R32F value needs two of
these fields, so bits [23:12] of its m go in the R field with exponent e + 12
and bits [11:0] in the G field with exponent e. The G channel of R32F is still
zero, as above.

The payload of a NaN texel is not visible, because every NaN leaves the filter
as ``0x7E00``.

BC blocks decode to 8-bit channels, which then convert like RGBA8 (with sRGB
where set). Texel (x, y) within a block has index ``n = 4 * y + x``.

BC1 holds the 16-bit endpoints c0 at bits [15:0] and c1 at [31:16], as RGB565
with R in [15:11], and 2-bit indices at bits ``[32 + 2n +: 2]``. The endpoints
expand to 8 bits by ``(r5 << 3) | (r5 >> 2)``, ``(g6 << 2) | (g6 >> 4)`` and
the same as red for blue, giving e0 and e1. The palette, per channel, is::

   c0 > c1:   p0 = e0, p1 = e1, p2 = (2*e0 + e1 + 1) / 3, p3 = (e0 + 2*e1 + 1) / 3
   c0 <= c1:  p0 = e0, p1 = e1, p2 = (e0 + e1 + 1) / 2, p3 = 0 with alpha 0

with integer division that truncates, and alpha 255 for every other entry. The
comparison is of c0 and c1 as unsigned 16-bit numbers.

BC2 holds 4-bit alphas at bits ``[4n +: 4]`` (alpha = a4 * 17) and a BC1
colour block at bits [127:64]. BC3 holds an alpha block at bits [63:0] and a
BC1 colour block at [127:64]. In BC2 and BC3 the colour block always uses the
``c0 > c1`` palette.

An alpha block (BC3 alpha, and each BC4 and BC5 channel) holds endpoints a0 at
bits [7:0] and a1 at [15:8] and 3-bit indices at bits ``[16 + 3n +: 3]``::

   a0 > a1:   p0 = a0, p1 = a1, p(k) = ((8 - k) * a0 + (k - 1) * a1 + 3) / 7   k = 2..7
   a0 <= a1:  p0 = a0, p1 = a1, p(k) = ((6 - k) * a0 + (k - 1) * a1 + 2) / 5   k = 2..5
              p6 = 0, p7 = 255

BC4 decodes R from one alpha block. BC5 decodes R from the block at bits
[63:0] and G from the block at [127:64].

BC7 and BC6H
~~~~~~~~~~~~

BC7 and BC6H blocks are 16 bytes of 4x4 texels, read as one 128-bit
little-endian word, and they are tiled and addressed exactly like BC2, BC3 and
BC5. Each texel is decoded bit-exactly as the Khronos Data Format
Specification gives it in its section on BPTC compressed texture image formats
(subsections BC7 and BC6H), which matches the Direct3D 11 decoders. That
section defines the modes, partition and anchor tables, endpoint and p-bit
layouts, index precisions, interpolation weights, the BC7 channel rotation
and the BC6H endpoint transform, unquantization and final scaling. The texel
index is ``n = 4 * y + x``, as for the other block formats.

A BC7 texel decodes to four 8-bit codes, which convert like RGBA8, through the
sRGB table for R, G and B when srgb is set. A BC6H texel decodes to FP16 bits
for R, G and B, which convert like RGBA16F, and A is 1.0 (``0x3C00``). srgb
must be 0 for BC6H, as the descriptor rules say.

A block whose mode is reserved decodes every one of its texels to zero
colour. For BC7 that is a block whose first byte is zero, and it gives
R = G = B = A = 0. For BC6H it is a block whose 5-bit mode field is one of
``10011``, ``10111``, ``11011`` or ``11111``, and it gives R = G = B = +0.0
with A = 1.0. Such a block is well-formed data, so its quad returns OK and no
counter counts it.

A BC6H_UF16 texel is never negative and never infinite, and neither format
ever yields a NaN. A BC6H_SF16 texel yields negative infinity (``0xFC00``) in
exactly one case, when its 16-bit interpolated value is -32768, which the
final scaling maps to ``0xFC00``. That happens for endpoints of -32768 and
-32768 at any weight, and for endpoints of -32768 and -32767 with a weight
below 32, for example. The texel then enters the filter as an infinity, with
the flags and results that any infinite RGBA16F texel gives, and it lies
outside the accuracy bound.

The final scaling of a BC6H_SF16 value takes the sign after it has scaled the
magnitude, as the Direct3D 11 decoder does, so an interpolated value of -1
scales to a magnitude of zero and gives +0.0 (``0x0000``), never ``0x8000``.
The Khronos text would set the sign bit there. The difference cannot be seen
in a result, because the filter gives +0.0 for every channel whose sum is
zero, but the decoder bench compares FP16 bits and follows this rule.

Filtering
---------

The filter adds the weighted texels of a lane exactly over every tap, level and
probe of the quad, then divides once by the total weight and the channel's
denominator and rounds once to FP16. The order of the passes never changes a
result.

For a lane in one pass, the four texels of a linear footprint are T00 at
(i0, j0), T10 at (i1, j0), T01 at (i0, j1) and T11 at (i1, j1), after
conversion and after border substitution. A border texel takes the sampler's
border colour in every channel, as the exact value ``x = b * D`` of the FP16
border channel b and the channel's D, whatever the format. An infinite or NaN b
stays infinite or NaN. The bilinear weights are integers that sum to 65536::

   u00 = (256 - alpha) * (256 - beta)      u10 = alpha * (256 - beta)
   u01 = (256 - alpha) * beta              u11 = alpha * beta

A nearest lane has the single tap T00 = T with u00 = 65536. The level weight
is L = 256 for a lane without blend. A lane with blend has L = 256 - frac in
its fine pass and L = frac in its coarse pass.

A cube corner texel is folded into the other three taps, which are the three
texels that meet at the corner. Every weight is scaled by 3 so that the third
stays an integer. With c the tap that holds the corner texel::

   no corner:   v_k = 3 * u_k
   corner c:    v_c = 0,  v_k = 3 * u_k + u_c      for k != c
   W_k = L * v_k

The value of the corner tap itself is never used. W_k is an exact integer of
at most 3 * 2^24, and the W_k of one lane sum to 3 * 2^24 over the fine and
coarse passes of a probe.

For every lane and channel the filter keeps an integer A, zero at the start of
the quad. For every pass in which the lane takes part, and every tap k of its
footprint except a corner tap, a finite value x_k adds::

   A = A + sign(x_k) * floor(W_k * |x_k| * 2^24)

The floor only drops bits of R32F products, because every other x_k is a
multiple of 2^-24. ``|A|`` stays below 2^80, so A fits in 81 bits with its
sign.

At the end of the quad, with N the lane's probe count (1 for SAMPLE_LOD) and
``Q = 3 * N * D``, the quotient ``A / (Q * 2^48)`` is formed with a constant
from a table of 64 entries (N from 1 to 16, D in 1, 3, 255 and 1023)::

   k(Q) = -ceil(log2 Q)
   K(Q) = floor(2^(15 - k(Q)) / Q + 1/2)

Every K(Q) lies in [2^15, 2^16) and none is a tie. A channel with A = 0 is
+0.0. Otherwise, with ``P = floor(log2 |A|)``::

   a = floor(|A| * 2^(15 - P))
   v = sign(A) * a * K(Q) * 2^(P + k(Q) - 78)

a is the top 16 bits of ``|A|``, exact when P <= 15. The channel is v rounded to
FP16 with RNE. A v of magnitude 65520 or more becomes an infinity, and values
below 2^-14 become FP16 denormals, or zero of v's sign.

Infinities and NaNs do not enter A. Each lane and channel keeps three flags
over the taps that A visits, the corner tap excluded:

* NaN, set by a NaN tap and by an infinite tap with W_k = 0,
* plus infinity, set by a positive infinite tap with W_k > 0,
* minus infinity, set by a negative infinite tap with W_k > 0.

A channel with the NaN flag or both infinity flags is ``0x7E00``. Otherwise a
channel with one infinity flag is ``0x7C00`` or ``0xFC00``, and one with
neither is the value above.

Against the float64 equations of the accuracy target, these steps differ only
by the sRGB table (at most 2^-13.1 relative), the truncation of a (below 2^-15
relative), the rounding of K (at most 2^-16 relative) and the R32F floors
(below 2^-46 absolute). The accuracy target covers finite texels and border
colours, R32F texels below 2^16 in magnitude and results with
``|f| <= 65504``, with two exceptions. A border colour outside [0, 1] can take
a UNORM8 channel beyond 1, where no FP16 value is within one code, so such a
channel is held to the 2-ULP rule instead. A negative border colour can cancel
the sRGB table values in a colour channel, and then their rounding is no longer
small against the result, so sRGB colour channels are covered only with border
colours that are not negative. On the inputs it covers, every result is within
0.6 ULP of f for FP16, R32F and RGB10A2 channels, within 0.9 ULP for sRGB
colour channels and within 0.13 code for UNORM8 channels, most of which is
the FP16 rounding itself (up to 0.125 code from 1.0 to 2.0). Infinite and NaN
texels, and R32F texels from 2^16 up, are defined above and lie outside the
target.

For example, take an RGBA16F trilinear lane with frac = 1, whose coarse pass
has alpha = beta = 1, with coarse T11 = 16384 and every other texel 0.25. T11
has W = 3, and A / (3 * 2^48) is ``0.25 + 2^-10 - 2^-26``, which gives
``0x3404``. An R32F bilinear lane at alpha = 128, beta = 0 between 1.0 and
``-(1 - 2^-13 - 2^-20)`` sums to ``2^-14 + 2^-21`` exactly and gives
``0x0408``.

Special values
--------------

NaN and infinite inputs take these paths, all defined above:

* a NaN coordinate, LOD, bias or gradient is read as +0.0,
* an infinite coordinate reduces to 0 under WRAP and MIRROR and clamps under
  CLAMP, BORDER and for a layer, and an infinite cube direction is replaced by
  its sign on the infinite axes,
* an infinite derivative gives ``L = 32767``, so the lane goes to its most
  minified level with N limited by max_aniso, and an ``inf - inf`` difference
  is read as +0.0,
* an infinite LOD or bias saturates in ``q88``,
* NaN and infinite texels and border colours set the filter's flags, so a zero
  weight on an infinite texel gives NaN, and an R32F texel of magnitude 2^16
  or more counts as an infinity.

Results and status
==================

A quad returns OK with its filtered value unless one of the errors below
applies. A beat with an empty lane mask is a null quad: it looks up nothing,
reads nothing and returns OK with zero data and no record. A beat that returns
an error status carries zero data, and a fault record is made for it as
described under the fault queue.

The checks before any texel is read are made in this order, and the first
that fails decides the record type: op code, descriptor index, sampler index,
descriptor validity (including its fetch), sampler validity (including its
fetch). Such a quad returns DESC_ERROR.

A quad that reads texels takes its status from the lines of all its passes.
If any line has a translation fault, the quad is a faulted quad and goes to
fault parking. Otherwise, if any line ended in a bus error, it returns
BUS_ERROR. Otherwise, if any data it needed was uncorrectable, it returns
DATA_ERROR.

Fault parking and replay
========================

Faulted quads reach result return in order. When a faulted beat reaches it,
if one of the 16 park slots is free and the warp has not been cancelled, the
warp is parked in it:

* the faulted beat's result is withheld and a parked fault record is made,
* beats of the same warp that are already in flight behind it are dropped at
  result return, with no result and no record,
* the warp's next beat to issue is set back to the faulted beat, and the warp
  is held, so no beat is issued twice.

If no park slot is free, the faulted beat returns XLATE_FAULT with a record
whose PARKED bit is clear, and the warp goes on with its next beat.

Software reads the record or the park slot, fixes the page tables, invalidates
the TLB if it changed a mapping that may be cached, and writes PARK_CMD. The
command is carried out once the warp has no beat in flight.

* REPLAY releases the hold. The warp issues again from the faulted beat, each
  beat only once it has been accepted, and each replayed quad is looked up
  afresh. A faulted line in ERROR is a miss, so its translation is looked up
  again. The lines of a walk that faulted stay PENDING until the miss table
  closes them, one entry at a time, so a quad that looks one of them up before
  then, a replayed quad included, shares the fault and is parked again. A warp
  that faults again is parked again, possibly in another slot.
* CANCEL returns the faulted beat and every later beat of the warp, including
  beats that arrive later, as XLATE_FAULT with zero data and no record.

In both cases the park slot is freed when the command is carried out, and the
warp slot and its credit are freed when beat 7's result has been sent. Results
of the warp that were sent before the fault stand. A trilinear quad whose coarse
level faults while its fine level is resident is a faulted quad as a whole, and
nothing of it is returned before the replay.

Ordering and shared resources
=============================

Quads are issued one per cycle in the age order of their warps, where a warp's
age is the cycle in which its beat 0 was accepted. A warp is skipped while it
is held, while its next beat has not been accepted, and while an older warp
slot with the same ``req_warp_id`` has not yet returned its beat 7. A replayed
warp keeps its age. Nothing reorders quads between issue and result return, so
results leave in issue order.

Wherever requests meet on one address or resource, the outcome is:

.. list-table:: Requests that meet
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - two quads on one line
     - The first lookup allocates the line and starts one fill. Later lookups
       hit it while it is PENDING or READY and use the same fill. A line has at
       most one fill in flight.
   * - two sub-passes on one set
     - Lookups are made in issue order, and each sees the allocations of every
       earlier sub-pass, so one line is never allocated twice. A way whose
       reference count is not zero is never chosen as a victim. When every way
       of the set is locked, the tag stage stalls until one unlocks, while the
       data store, decode, filter and result return keep running. A set that
       stays locked with an uncorrectable count is unlocked by a clear point.
   * - a lookup on an ERROR line
     - The lookup is a miss and allocates another way. Quads that already hold
       the ERROR line still see its error. The ERROR way becomes INVALID when
       its reference count drains.
   * - two misses to one page
     - The second takes the first walk's answer, a fault included, as long as
       that walk is outstanding or still answering its waiters (compared on
       VA[47:12]), and issues no walk.
   * - two quads on one descriptor or sampler
     - One fetch. The quads behind it wait in order.
   * - fetches for different descriptors or samplers
     - They overlap, and their entries fill in the order in which their data
       returns. An entry that is being fetched is never replaced. Quads leave
       the descriptor cache in order, and an error found by a fetch is
       reported with the quad that uses the entry.
   * - a refetch and new traffic
     - The refetch goes first on the AR channel. The data store waits at the
       failing entry, the tag stage keeps tagging until the footprint FIFO is
       full, and other fills keep going.
   * - a replayed warp and new warps
     - The replayed warp is older, so it issues first. Its lines are looked up
       again like any other quad's.
   * - an invalidate and traffic in flight
     - Quads issued before a descriptor cache invalidate use the old contents,
       quads issued after it use none of them. Every texel cache lookup made
       after the INVALIDATE write uses none of the old lines. A quad in flight
       at the write can read some lines from before the clear point and
       fetch others after it. A fill whose translation was looked up before a
       TLB invalidate completes with the old translation.
   * - two warps with one shader warp id
     - All results of the older warp are returned before any beat of the
       younger warp is issued.
   * - a park command and beats in flight
     - The command waits until the warp has no beat in flight.
   * - fault records and results
     - A record enters the queue when its unit finds the error, so records of
       different units are not in result order.

The order is free, and tests must not depend on it, in these cases: results of
different warps other than the two rules above, AR order among line fills,
walk order, the victim way among unlocked ways, the TLB entry and descriptor
cache entry replaced, and the number of cycles between a request and its
result.

Rules settled by model checking
-------------------------------

The Murphi models in ``model/`` settled these rules, which the tests also
follow:

* PARK_CMD is carried out only after the park has been applied at the front
  end (the warp is held and rewound) and the warp has no beat in flight. A beat
  issued after the fault and before the park is dropped at result return and
  issued again, so no beat returns twice.
* CANCEL returns the faulted beat and every later beat in beat order.
* The three invalidates are independent and can be pending together.
* A texel cache clear point waits for an empty footprint FIFO and for no
  sub-pass between its lookups and its FIFO write, because a reference held
  there would be wiped and its line given to another tile. A sub-pass stalled
  in the lookup stage does not hold up the clear point. It gives back its
  references and repeats its lookups after the clear, so it never waits for a
  line that the clear made INVALID.
* A refetch of a line whose fill ended in a translation fault translates again,
  and returns OK when the page is now mapped. A line in ERROR after a bus error
  whose state is found bad is refetched and can return OK.
* An uncorrectable miss entry keeps its ARID until its outstanding beats have
  arrived and been discarded, and its line goes to ERROR, so every quad using
  that line returns DATA_ERROR.
* A line that takes a double-bit error is not read again before its refetch has
  marked it PENDING.
* A way found in ERROR for the requested line, or with bad parity, never hits
  again and becomes INVALID once its count drains and no fill owns it. Any way
  with a zero count and no owning fill can be a victim.

Errors
======

Every error is detected, and no path delivers data that failed its check. The
table gives each error's handling, the status of the quads it affects, the
fault record and the error counter. Records are made as described under the
fault queue.

.. list-table:: Error handling
   :header-rows: 1
   :widths: 24 36 12 14 14

   * - Event
     - Action
     - Status
     - Record
     - Counter
   * - reserved op on an active beat
     - no lookup
     - DESC_ERROR
     - DESC_INVALID
     - DESC_ERROR
   * - descriptor index not below DESC_COUNT
     - no fetch
     - DESC_ERROR
     - DESC_INDEX
     - DESC_ERROR
   * - sampler index not below SAMP_COUNT
     - no fetch
     - DESC_ERROR
     - SAMP_INDEX
     - DESC_ERROR
   * - descriptor fails validation
     - entry kept as failed
     - DESC_ERROR
     - DESC_INVALID
     - DESC_ERROR
   * - SLVERR or DECERR on a descriptor fetch
     - entry kept as failed
     - DESC_ERROR
     - DESC_BUS
     - BUS_ERROR, DESC_ERROR
   * - sampler fails validation, or SLVERR or DECERR on its fetch
     - entry kept as failed
     - DESC_ERROR
     - SAMP_INVALID
     - DESC_ERROR (and BUS_ERROR for a bus error)
   * - parity error in a descriptor, sampler or level-table entry
     - entry invalidated and fetched again, the quad waits
     - OK
     - none
     - DESC_PARITY, once for each bad word
   * - parity error in the filter's copy of a border colour
     - the sampler entry is invalidated, so its next use fetches it again
     - DATA_ERROR
     - DATA (address 0)
     - DESC_PARITY
   * - parity error in a descriptor cache tag or valid bit
     - the entry never hits and is invalidated, and a fill in flight into it
       is dropped, so its quads fetch again
     - OK
     - none
     - DESC_PARITY
   * - uncorrectable descriptor cache pin count
     - the entry is never replaced until no quad holds a descriptor cache pin,
       consumers go on
     - OK
     - none
     - META_ERROR
   * - SLVERR or DECERR on a line fill or refetch
     - line ERROR
     - BUS_ERROR
     - LINE_BUS
     - BUS_ERROR
   * - translation fault on a line fill
     - line ERROR with the fault flag, warp parked
     - none, or XLATE_FAULT when not parked or cancelled
     - XLATE
     - XLATE_FAULT
   * - single-bit error in the data store
     - corrected
     - OK
     - none
     - DATA_SBE
   * - double-bit error in the data store
     - refetch of the line into its own slot from its recorded PA, the data
       store rewinds to the entry
     - OK
     - none
     - DATA_DBE, REFETCH
   * - third failed read of one footprint FIFO entry (double-bit error or bad
       state after two refetches)
     - entry retired, line left as it is
     - DATA_ERROR, unless another line of the quad decides first
     - DATA (line VA), only with DATA_ERROR
     - DATA_DBE or STATE_PARITY
   * - tag, valid or state parity error at lookup
     - forced miss in another way, the bad way becomes INVALID when its count
       drains
     - OK
     - none
     - TAG_PARITY
   * - TLB entry parity error
     - entry invalidated, walk
     - OK
     - none
     - TLB_PARITY
   * - line state parity error at the footprint FIFO head
     - wait until no fill owns the slot, then refetch
     - OK
     - none
     - STATE_PARITY, REFETCH
   * - uncorrectable reference count
     - the line is never evicted again until the next clear point,
       consumers go on
     - OK
     - none
     - META_ERROR
   * - uncorrectable miss entry
     - fill dropped, line ERROR with the data flag
     - DATA_ERROR
     - DATA (line VA)
     - META_ERROR
   * - double-bit error in a request RAM beat
     - the beat issues as a null quad
     - DATA_ERROR
     - DATA (address 0)
     - REQ_DBE
   * - double-bit error in a footprint FIFO payload
     - lines released through the side array, error held to the end of the
       quad
     - DATA_ERROR, unless another line of the quad decides first
     - DATA (address 0), only with DATA_ERROR
     - FIFO_DBE
   * - double-bit error in one copy of a side-array word
     - the other copy is used
     - OK
     - none
     - FIFO_DBE
   * - fault queue full
     - record dropped, OVERFLOW set
     - unchanged
     - dropped
     - FAULTQ_OVERFLOW

Single-bit errors in the request RAM, the footprint FIFO, the side array, the
reference counts, the descriptor cache pin counts and the miss entries are
corrected and not counted. The rows
that need more detail follow.

Data store errors
-----------------

The data store reads footprint FIFO entries ahead of their retirement and
retires an entry only after all of its words passed the ECC check. On a
double-bit error in any word of the head entry, or a bad state on one of its
lines, the data store rewinds its read pointer to that entry and the line is
refetched through the reserved miss entry (ARID 0x80) into the same slot, which
rewrites the data, the state and its parity. The refetch reads the physical
address recorded for the slot, without a walk. Every consumer of the line sees
the refetched data.

Detection is the cycle in which the data store decides to rewind. The refetch
AR handshake comes exactly 5 cycles later, so an error detected in cycle 100
has its refetch AR taken at the end of cycle 105. In between, the request
leaves the data store from a register, the refetch entry takes it, the slot's
recorded address is read and the AR register is loaded. The latency holds
whatever other line updates and fills are in flight, even with a fill closing
in every cycle, as long as the refetch entry is ready, the slot's recorded
address is valid with good parity, no fill owns the slot and
``m_axi_arready`` is high. The AR comes later when

* the refetch entry is still busy with an earlier refetch, which it must close
  before it takes the new request, or that refetch's closing ERROR is still
  waiting for the update register,
* a fill still owns the slot (a bad state found while the line's fill is
  outstanding), so the refetch waits for that fill to end,
* the recorded address is invalid or has bad parity, so the refetch is
  translated again as described below,
* ``m_axi_arready`` is low, which holds the AR on the port.

A slot's recorded physical address is marked invalid when the slot is
allocated and valid when its fill's AR issues, and it is parity protected. For
a bad line state, the data store first waits until no fill owns the slot.
Whatever the cause, when the recorded address is invalid or has bad parity,
the refetch is translated again from the line's tag through the normal miss
path.

After the rewind the data store reads no entry until the refetch has visibly
started or has closed, so that the rewound entry never checks the old row or
the old state again and never releases the line under a refetch that is still
to come. The wait ends in the first cycle in which one of these holds:

* the tag stage shows the refetched slot PENDING with good state parity, on a
  line of the head entry,
* the miss table's state update register holds READY or ERROR for that slot,
  and an earlier update in that register since the request was taken was the
  refetch's PENDING for the slot,
* the update register holds ERROR with the data flag for that slot, no
  PENDING for the slot has passed since the request was taken, and the
  refetch entry has been free (ready for a request) in an earlier cycle since
  then.

The second case is the refetch's own closing update, and it ends the wait
even when the state parity went bad in the cycle the PENDING was written. The
third case is the close of a refetch whose own request word became
uncorrectable before its PENDING, which closes the line with the data flag and
sends no PENDING. It is taken from the update register, so a state parity that
goes bad as that ERROR is written does not hold the head.

An update for the slot before the refetch's PENDING does not end the wait,
because a fill that still owns the slot when the refetch request is taken
closes it first. That fill can close the slot with ERROR and the data flag as
well, so the data store tells the two closes apart by the refetch entry's
ready. The miss table must keep these two rules for this to work:

* a refetch entry that closes without a PENDING is ready for a new request
  in the cycle before its closing update reaches the update register at the
  latest, and stays ready until it takes one,
* a fill's update for the slot reaches the update register no later than the
  first cycle in which the refetch entry that waits on it is ready.

The refetch entry is ready (``refetch_ready`` high) in a cycle exactly when it
has no refetch under way and the closing ERROR of its last refetch, if there is
one, is loaded into the update register at the end of that cycle or was loaded
earlier. That ERROR is loaded only at the end of a cycle that does not follow
an R handshake, so it waits as long as R beats arrive back to back, and the
entry is not ready during all of that time. The entry is ready in the cycle
before the ERROR reaches the update register, so the first rule holds.

After the PENDING, no other update can reach the slot until the refetch
closes, because the rewound entry holds the line, the refetch marks the slot
only once no fill owns it, and a new refetch is not taken while the closing
ERROR of the previous one waits. The PENDING of a second refetch can therefore
never pass the first one's ERROR. No rule limits the number of cycles between
the request and the PENDING, and the wait does not count them.

Each head entry gets at most two refetches. The third detection on the same
entry retires it with DATA_ERROR for its quad. The line stays as it is, so a
later quad that reads it can refetch it again. A quad whose refetch ends in a
bus error returns BUS_ERROR, and one whose translation faults on a retranslated
refetch is a faulted quad.

A refetch that fetches has exactly two causes, a double-bit error in a word
of the head entry and a bad state parity on one of its lines. A bad state is refetched
whatever the line's state was meant to be, so an ERROR line whose state parity
goes bad is fetched again and its quads return OK if the memory now answers
OKAY, and a line whose walk faulted is translated again. Each detection
counts DATA_DBE or STATE_PARITY, and each refetch that marks its line PENDING
counts REFETCH.

A bad tag parity is never a cause of a fetch. A refetch rewrites the data and
the state but not the tag, so it could not repair the tag, and every quad that
holds the line would only spend its two refetches on it. The head check
therefore takes a line with good state and good data as it stands even when
its tag parity is bad: a READY line is read, and a bus-error line gives its
quads BUS_ERROR (its record was written when its fill closed). A line whose
walk faulted is the exception, because its warp would be parked under a page
that the bad tag cannot give. The head check hands it to the refetch entry,
which does not translate a bad tag, so the entry marks the line PENDING and,
as the walk left no recorded PA, closes it with the data flag. Its
quads return DATA_ERROR with a FAULT_DATA record of address zero, and the case
counts TAG_PARITY and REFETCH once per head check. The bad way is found by the
next lookup of its set, which counts TAG_PARITY and misses.

No record, result or register carries an address read from a tag with bad
parity. Where one would name such a line, it holds zero:

* The FAULT_LINE_BUS record of a fill takes the line VA from its miss entry,
  not from the tag, so it names the line whatever happens to the tag later. A
  refetch whose line VA came from a bad tag and that ends with SLVERR or
  DECERR makes a FAULT_LINE_BUS record of address zero.
* The data store makes no record for a bus-error line, and the fault VA that it
  passes on with BUS_ERROR is zero when that line's tag is bad. No result, park
  slot or fault record shows a bus error's address from the data store.
* A FAULT_DATA record for a line closed with the data flag, or for the third
  detection on an entry, has address zero when the line's tag is bad.
* In a quad whose data was lost (a lost FIFO payload, a third detection, or an
  entry skipped after either), a line whose walk faulted and whose tag is bad
  does not decide the status as a translation fault, and the warp is not
  parked on it. The line counts as lost data, as it would after the refetch
  entry had closed it, so the quad returns DATA_ERROR with a FAULT_DATA record
  unless another line decides the status.

The head check itself counts TAG_PARITY at most once per check, when the check
fails (a double-bit error, a bad state, or a faulted line with a bad tag) and
the failing line has bad tag parity and its tag may be needed. The failing line
is the one the check refetches or would name in a record: the first line of
the entry with a bad state, else the first ERROR line whose walk faulted and
whose tag is bad, else the line of the lowest-numbered data bank with a
double-bit error. Its tag may be needed when

* the failing line has a bad state, because the bits in doubt include the
  fault flag, so the head check cannot tell whether a recorded PA exists or
  the refetch must be translated again from the tag,
* the failing line's walk faulted, so no PA was recorded,
* the check is the third detection on its entry, which takes the failing
  line's VA for the quad's FAULT_DATA record. This counts even when the quad's
  status is later decided by a translation fault or a bus error and no record
  is made.

A check that refetches a READY line for a double-bit error alone does not count
TAG_PARITY, because that line's fill recorded its PA and the refetch reads from
it. If the recorded PA has bad parity as well, the refetch entry, which does
not translate a bad tag, closes the line with the data flag. The check of an
entry whose payload is lost, or of one skipped after its quad's data was lost,
does not fail in this sense and counts none of DATA_DBE, STATE_PARITY and
TAG_PARITY.

.. list-table:: Refetch causes
   :header-rows: 1
   :widths: 40 30 30

   * - Found by the head check
     - Refetch
     - Counters
   * - double-bit error in a READY line
     - from the recorded PA, or translated again when it has bad parity
     - DATA_DBE, REFETCH (never TAG_PARITY)
   * - bad state parity on a READY or ERROR line
     - from the recorded PA, once no fill owns the slot
     - STATE_PARITY, REFETCH, and TAG_PARITY when the tag is bad
   * - bad state parity on a line whose walk faulted
     - translated again from the tag
     - STATE_PARITY, REFETCH, and TAG_PARITY when the tag is bad
   * - third detection on one entry
     - none, the entry retires
     - DATA_DBE or STATE_PARITY, and TAG_PARITY when the failing line's tag is
       bad
   * - bad tag parity on an ERROR line whose walk faulted
     - none: the refetch entry closes the line with the data flag
     - TAG_PARITY, REFETCH
   * - bad tag parity on any other line
     - none
     - none

Reference counts and miss entries
---------------------------------

Reference counts and the slot and address fields of miss entries carry SECDED.
An uncorrectable reference count locks the line: it is never chosen as a victim
again until the next clear point, and the quads that use it read it normally.
An uncorrectable miss entry drops its fill. The entry stays allocated until
both beats of its burst have returned, so its ARID is not reused early, and
their data is discarded. The line becomes ERROR with the data
flag, and every quad that uses it returns DATA_ERROR.

A fill entry reads the word that holds its line VA only when it requests its
walk and when it closes, while its AR and its R beats take the slot from a
second SECDED word, so an error that reaches the line VA word after the walk
request changes nothing for a fill that completes. The refetch entry also keeps
its slot twice, so when its own word is uncorrectable it still closes the line
with the data flag, once no fill owns the slot.

Texel cache clear point
-----------------------

The tag stage clears the texel cache at a clear point. It makes one for a
texel cache invalidate, and on its own when a lookup has waited 1,024
consecutive cycles on a set whose ways are all locked while one of them has an
uncorrectable count. From the cycle after the request the tag stage takes no
new sub-pass and makes no lookup, and a sub-pass whose lookups are all made
still goes on into the footprint FIFO. The clear point is the first cycle in
which every entry written to the FIFO has retired, no entry waits in the tag
stage's output register, no allocation is being handed to the miss table, the
miss table holds no fill entry, no refetch entry and no entry still to be
closed (a bus error record or an ERROR update not yet sent), and no line state
update waits in the miss table's output register. The miss table reports the
state of its entries to the tag stage, and line states are not consulted, so a
PENDING line whose state parity has gone bad still holds the clear point off
until its fill has ended. An allocation holds it off from the cycle it is
handed to the miss table, and a fill until the cycle after its READY or ERROR
has reached the tag stage. Every true reference count is zero
then, and no fill or refetch is outstanding. In the next cycle every line
becomes INVALID, and every count, lock and kill mark is cleared, the counts
found uncorrectable included. A sub-pass caught in the lookup stage with some
lookups made gets its references back through the clear and makes all its
lookups again from the cycle after, so a line it had allocated is fetched
again. INVALIDATE.TEXEL_CACHE reads 0 only after the clear.

Only the sub-pass in the lookup stage repeats its lookups. The earlier
sub-passes of its pass have already retired from the FIFO, and the status they
found goes into the pass as for any other quad. For example, a pass whose two
lines use the same data banks is split into two sub-passes. When the first
line's fill ends in a bus error before the clear point and the second
sub-pass waits on a locked set, the quad returns BUS_ERROR, and the clear
fetches neither line again for it.

Because lookups stop before the clear point and the clear point needs an empty
FIFO and an idle miss table, a clear never meets a lookup, an allocation, a
reference release, a state update or a refetch in the same cycle. A lookup
that would fall in that cycle is made after it against the cleared tags. A
clear point made on its own also serves an invalidate written before it, and
writes no fault record.

The order in which the sub-passes of one pass are looked up is not specified,
so a split pass near a clear point can end in either of two ways. Take a pass
split into a sub-pass on a line that an earlier quad allocated and whose fill
is outstanding, and a sub-pass on a set whose ways are all locked, with a
clear point made while the locked sub-pass waits. When the line's sub-pass is
looked up first, it waits in the FIFO and the clear point waits for the fill
to end, so the quad takes the fill's outcome. It returns OK, returns
BUS_ERROR, or is a faulted quad with a FAULT_XLATE record of its own.
When the locked sub-pass is looked up first, the other one is looked up only
after the clear, finds the line INVALID and fetches it again, so the quad
returns OK and makes no record. In both orders the earlier quad takes the
fill's outcome, a bus error makes one LINE_BUS record and counts BUS_ERROR
once, and a faulting walk counts XLATE_FAULT once.

Footprint FIFO and side array
-----------------------------

Each footprint FIFO entry is split into a payload and a side word. The side
word carries the line slots, the quad tag and the end-of-pass and end-of-quad
marks, and is stored in two copies, each with SECDED. A double-bit error in the
payload releases the entry's lines through the side word and marks the quad.
The error is held until the entry with the quad's end-of-quad mark, and then
exactly one result is sent for the quad. It is DATA_ERROR with a FAULT_DATA
record, unless a line of the quad has a translation fault or a bus error, which
then decides the status as under Results and status, and no FAULT_DATA record
is made. The same holds for the third failed read of an entry. A double-bit
error in one copy of a side word is repaired from the other copy, so the quad
is not affected. Both copies failing at once is outside the fault model of this
release.

Descriptor cache metadata
-------------------------

Each of the 64 descriptor and 64 sampler entries has an even-parity bit over
its tag and valid bit, and every entry is checked in every cycle. A bad entry
neither hits nor holds up a quad that waits for its index. It is invalidated in
the next cycle and counts DESC_PARITY once, and a fill in flight into it ends
without making it valid. Several bad entries in one cycle add their number to
the counter.

A pin counts the quads that hold an entry, from the lookup until the filter
releases the quad. Each pin count is 9 bits, stored in a SECDED word that is
decoded and written back in every cycle, so a single-bit error is repaired
within a cycle. A double-bit error counts META_ERROR once. The entry is then
never replaced and its count is no longer updated, until no quad holds any
descriptor cache pin. At that point, at the latest when the block is idle,
every pin count is cleared. Quads that use the entry read it normally. Errors
of three or more bits in one word are outside the fault model.

Reset in mid-traffic
====================

A reset may come at any cycle, including with 128 fills, a refetch and eight
walks outstanding, parked warps and a full fault queue. Everything in flight is
dropped without a result or a record, and the registers return to their reset
values. Because the AXI slave and the MMU are reset at the same time, no R beat
or walk response of a dropped request arrives afterwards, and every ARID and
walk id is free in the first cycle after reset. The shader must be reset at the
same time too, so it drops its credits and its partial warps, and counts the
32 request credits advertised after reset from zero.

Performance targets
===================

The four targets below are the customer's. Each is measured by a top-level
test in the testbench as described here, with these common conditions unless a
target says otherwise:

* the memory model is the AXI RAM behind a latency wrapper that returns the
  first beat of a burst 256 cycles after its AR handshake and the second beat
  on the next cycle, with ``m_axi_arready`` always high and at most one R beat
  per cycle,
* the MMU model answers a walk 32 cycles after its request with 64 KiB pages,
* the shader model sends a beat in every cycle in which it is able to, and
  advertises 64 result credits after reset, returning each one in the cycle
  after its result,
* nothing is preloaded, so the first descriptor, sampler and line fetches are
  part of the run.

.. list-table:: Targets
   :header-rows: 1
   :widths: 22 18 60

   * - Target
     - Limit
     - Measurement
   * - RGBA8 bilinear throughput
     - at least 0.9 quads per clock
     - 2,000 warps (16,000 quads) of SAMPLE with all lanes active on 64x64
       RGBA8 textures with MIP_NONE, linear filters and WRAP. Each quad is at
       a random position, rotated by a random angle and minified by a random
       factor from 1.0 to 1.4. The rate is 16,000 divided by the cycles from
       the acceptance of the first beat to the sending of the last result,
       both included. The run is made once with one texture and once with 16
       textures of 16x16 texels sampled at equal coordinates.
   * - BC7 and BC6H bilinear throughput
     - at least 0.9 quads per clock
     - The one-texture run of the RGBA8 row, made once with a 64x64 BC7
       texture and once with a 64x64 BC6H_SF16 texture of random blocks.
   * - AXI read-data utilisation
     - R channel busy at least 85% of cycles
     - 500 warps of SAMPLE on a 4096x4096 RGBA8 texture with a full mip
       chain, MIP_LINEAR, linear filters, WRAP and max_aniso 1. Every quad has
       a pixel step of ``2^3.5`` texels of level 0 on both axes, so every lane
       blends levels 3 and 4 at fraction 128. The quads sweep the texture in
       raster order on a grid of 256 by 128 texels of level 0, 16 quads to a
       row and 512 to a sweep, and each quad is placed at a random offset from
       its grid point, 16 to 144 texels across and 16 to 80 down. Busy cycles
       are those with ``m_axi_rvalid`` and ``m_axi_rready`` both high, counted
       from 2,048 cycles after the first R beat to the acceptance of the last
       request beat, which leaves out the warm-up and the drain.
   * - Filtering accuracy
     - one code for UNORM8 channels, 2 ULP for FP16 channels
     - See below.
   * - ECC recovery
     - zero wrong results, each affected warp done within 600 cycles
     - See below.

The trilinear workload is bound by line fills. The lanes of a quad are
``2^0.5`` texels apart on level 3 and ``2^-0.5`` on level 4, and the grid keeps
the footprints of different quads out of each other's lines on both levels. A
line comes back only in the next sweep, after about 2,000 other fills, which
is far more than the 256 lines of the cache. With the offsets uniform over whole tiles, a quad
needs ``(1 + 2.41 / 8) * (1 + 2.41 / 4) = 2.09`` lines of level 3 and
``(1 + 1.71 / 8) * (1 + 1.71 / 4) = 1.73`` lines of level 4, which is 3.82
fills or 7.64 R beats per quad. At the full rate of two passes per quad and one
pass per cycle the quads would need 3.8 R beats per cycle, so the R channel is
the bottleneck. At 85% busy the block runs 0.11 quads per clock and, with a
fill taking 257 cycles from AR to its last beat, keeps about 110 line fills
outstanding.

Accuracy is a bound on the model's arithmetic against the float64 equations,
and the RTL must match the model bit for bit on every result. The float64 path
takes the model's discrete choices (faces, texel indices, border and corner
texels, alpha and beta, levels and fraction, N and probe positions), the
decoded 8-bit BC palette values and BC7 codes and the decoded BC6H FP16
values, and evaluates the rest in float64: exact
texel values (the UNORM quotient, the sRGB function, FP16 and FP32 values),
the weights ``(256 - alpha) / 256`` and so on, the products and sums, the blend
with ``frac / 256``, the average with an exact ``1 / N`` and the corner average
with an exact one third. The test covers every format with and without sRGB
where allowed, every N from 1 to 16, every mip and address mode, and cube
seams and corners, with random texel data and finite FP16 and FP32 texels.
For every channel of every OK lane, with h the result decoded from FP16 and f
the float64 value:

* channels of RGBA8 without sRGB, the alpha of RGBA8, and every channel of BC1
  to BC5 and BC7 without sRGB must have ``|h - f| <= 1/255``,
* channels of RG16F, RGBA16F and BC6H must have ``|h - f| <= 2 * ulp(f)``, where
  ``ulp(f) = 2^(max(floor(log2 |f|), -14) - 10)`` and ``ulp(0) = 2^-24``,
* every other channel (RGB10A2, R32F and sRGB colour channels) is held to the
  same 2-ULP rule.

For ECC recovery the testbench injects errors into data-store words as they
are read, independently for every 64-bit word read: a single-bit error with
probability 1/1,000 and a double-bit error with probability 1/10,000. Every
result must equal the model's result without injection. An affected warp is
one in which a double-bit error was detected. The 600-cycle limit is held on
the following two measurements, with both end cycles counted, and on the added
time described after them:

* An isolated warp, sent only after the previous warp's last result, whose
  own new line is read with a double-bit error when it is first read. It is
  measured once each on an RGBA8, a BC7 and a BC6H texture. Its time
  runs from the acceptance of its beat 0 to the sending of its last result
  beat.
* A streaming run of at least 2,000 warps that mixes bilinear and trilinear
  quads on new and resident lines, with the shader keeping every warp slot in
  use. The time of an affected warp runs from the cycle in which the data
  store detects the error to the sending of the warp's last result beat. The
  run must show at least 20 detected double-bit errors.

Detection is not visible at the ports, so the streaming run takes as the
detection cycle the fifth cycle before the handshake of the refetch AR (ARID
0x80). That is the refetch latency given under data store errors, and it holds
in this run because ``m_axi_arready`` is always high and every refetched line
has a good recorded address. A refetch that waited for the refetch entry to
finish an earlier refetch was detected earlier than that, and its warp's time
is counted from that earlier detection. The affected warp is the warp of
the first quad in result order that uses the refetched line and whose result
is sent after the refetch's last R beat. The streaming time starts at the
detection because a warp that waits behind 31 others cannot meet a fixed
figure counted from its acceptance.

A warp that takes more than 600 cycles with no error at all cannot meet a
fixed figure counted from its acceptance or from the detection. For such a warp
the limit is held on the time the error adds: with the same stimulus, seeds and
latencies, the affected warp's last result beat may be sent at most 600 cycles
later than in a run without the injection, both runs counted from the first
cycle after reset. The case is a 16x anisotropic trilinear warp whose lanes sit
16 texels apart. Every pass is split into sub-passes, so even without errors
the warp needs several hundred sub-passes at one per cycle, and an error adds
the refetch (about 270 cycles) to that. The test keeps such warps in every warp
slot and runs the same stream three times in one simulation, each after a
reset: without errors, with a double-bit error in one new line of the measured
warp, and with double-bit errors in two of its new lines. The reset also
restarts the random streams of the memory, MMU and shader models, and the
injection draws no random number, so every AR and result up to the first
refetch AR must be the same as in the run without errors. A run ends with the
next reset once the measured warp has sent its last result, and every result
sent until then is checked against the model. Both added times must be at
most 600 cycles, and the test also reports the time from detection.
