==================
Microarchitecture
==================

Abbeyleix-TMU is one in-order pipeline with a decoupled texel cache. Every
quad goes from the front end through descriptor lookup, the cube front, LOD
and addressing into the tag stage, which can run up to 512 sub-passes ahead of
the data store. Decode, filter and result return follow the data store. The
fill engine, micro-TLB, fault manager and registers hang off that spine. The
whole block runs on one clock at 320 MHz, and a stage holds about two 32-bit
adds or one 16x16 multiply.

::

   request ─► FE ─► DSC ─► CUBE ─► LOD ─► ADDR ─► TAG ═► footprint FIFO ═► DATA ─► DEC ─► FLT ─► RET ─► result
   credits    ▲      │                             │ miss                    ▲ fill                │  credits
              │      │ descriptor fetch            ▼                         │                     │ fault
              │      └───────────────────────► MISS ─► AXI AR ... AXI R ─────┘                     ▼
              │                                  │ translate                                     FAULT
              │                                UTLB ◄─► MMU port                                   │
              └──────────────────────────── replay and cancel ◄────────────────────────────────────┘
                               REGS (APB, irq) controls and observes every unit

The interface specification defines everything seen at the ports. This
document explains how the units get there.

Units
=====

The front end (``abt_fe``) takes one beat per clock into the request RAM, 32
warp slots of eight beats, and issues one quad per clock. Each slot has a
next-beat pointer and a hold bit, and issue picks the oldest slot that is not
held, whose next beat has arrived and that has no older slot with the same
shader warp id. The front end also returns request credits, counts each
warp's quads in flight, and carries out replay and cancel.

The descriptor and sampler cache (``abt_dsc``) holds 64 descriptors and 64
samplers, with a level table per descriptor (the offset of each level and the
layer stride, in 128-byte units). A miss fetches over AXI while the quad
waits, validates the entry and computes the level table. Entries are pinned
from lookup until the quad's result leaves the filter, and each entry carries
parity. A failed fetch or validation stays in the cache as a failed entry, so
the next quad with that index fails at once.

Most fetches start well before the quad gets there. The front end hints the
indices of every accepted beat with work, and ``abt_dsc_prefetch`` queues
them per cache (four deep, dropping a repeat of the last hint and any hint
that finds its queue full). The queue heads are compared against the tags
apart from the quad's lookup, and a missing entry starts one of 16 fetch
slots per cache when a slot and an unpinned victim are free. A failed
prefetch fills nothing and records nothing, so the quad's own lookup fetches
again and makes the one fault record. Tags and valid bits carry parity, and
pin counts carry SECDED and are rewritten every cycle (``abt_dsc_meta``). An
unreadable pin count keeps its entry until no quad holds a pin, and then every
count is zeroed. Fault records of the lookup and of the filter's border copy
are queued in ``abt_dsc_faults``.

The cube front (``abt_cube``) runs for every quad but only changes cube
views. It picks each lane's face, takes the reciprocal of the major axis from
a 128-entry table with two Newton steps, and forms face coordinates and
face-space derivatives. After it, LOD sees the same kind of input for every
view.

The LOD unit (``abt_lod``) works per lane in the log domain. A 128-entry
mantissa table gives log2 in Q8.8, so rho, the anisotropy, the probe count N
and lambda are all adds, compares and small tables. Bias, clamp and the mip
mode give each lane its own level, fraction and N.

Addressing (``abt_addr``) turns a quad into passes, one probe at one level for
all four lanes. For each pass it computes every lane's probe position, the
texel coordinates with 8 sub-texel bits, the address mode per axis, the layer
or cube face, the seam and corner mapping, and the line address and bank of
each texel. It then splits the pass into sub-passes so that no sub-pass needs
two lines from one tag bank or two words from one data bank.

The micro-TLB (``abt_utlb``) holds 32 translations of 4 KiB or 64 KiB pages,
keeps eight walks outstanding on the MMU port and merges misses to one page.

The tag stage (``abt_tag``) looks up the lines of each sub-pass, allocates
misses, takes a reference on every line it uses and writes one footprint FIFO
entry per sub-pass (``abt_fpfifo``, 512 entries). A texel cache invalidate is
handled here and not in the front end, because a quad upstream may be waiting
at the tag stage for a set that only the clear can unlock. The tag stage stops
its lookups, lets the FIFO drain and clears every line, count and lock mark at
the first cycle with nothing in flight. It makes the same clear point by itself
after a lookup has waited 1,024 cycles on a locked set with an uncorrectable
count, so that such a set never hangs the block.

The miss table (``abt_miss``) has 128 fill entries and one refetch entry. A
fill entry translates its line, records the physical address of the slot,
issues one two-beat AR and writes each R beat straight into the data store.
When the translation queue is empty, a new allocation goes to the micro-TLB in
its own cycle, and a hit loads the AR register directly when the channel is
free, so a miss reaches ``m_axi_arvalid`` 4 cycles after the tag stage
allocates it (5 after its lookup). Entries that find the queue or the channel
busy wait in the table and are picked in turn. The line's READY or ERROR is
chosen in the cycle of its last data write and reaches the tag stage a cycle
later from the update register (see below). Entries that end without a good fill
are closed one at a time by the close engine, which sets the line ERROR and
sends the LINE_BUS record of a bus error. A burst that ends with SLVERR or
DECERR puts its entry, a fill or the refetch, into a queue of 129 places (every
fill entry and the refetch entry) at its last beat, so the records leave in the
order the bursts ended. A refetch closed for another reason goes first, because
the data store head waits on it. The other closing fills are picked
round-robin, and the queue head and that pick take turns, so entries that fault
again right after their reallocation cannot keep an older one waiting, and
neither side can hold off the other: at most 257 closes of other fills start
while a fill waits. A candidate is marked in the queue from its last beat until
the engine takes it, and a queue head whose candidate is not marked is dropped
without a close. That cannot happen, but it means a close is only ever started
for an entry that is waiting in CLOSE.

The data store (``abt_data``) has 8 banks of 256 rows, each row two 64-bit
words with their own SECDED. It reads the FIFO head entry once every line of
it is READY or ERROR, corrects single-bit errors and gathers the texels of a
pass for decode. It is built from four parts:

======================  =====================================================
Module                  Contents
======================  =====================================================
``abt_data_head``       head check of the entry's lines, bank rows and read
                        enables, the issue decision
``abt_data_store``      the eight banks, each an ``abt_data_bank`` with its
                        RAM, fill register, read bypass and SECDED encode
                        and decode
``abt_data_check``      read and check stages, retire or rewind, the refetch
                        request and its wait, error events
``abt_data_pass``       pass assembly, the single pass of a lost quad, and
                        fault records
======================  =====================================================

Each bank registers its own copy of a fill beat's slot and encoded data and
writes it into the RAM a cycle after the beat arrives. With one register for
all banks, one net would drive all 48 RAM macros, and an earlier version of
the store missed the clock on exactly that net. The RAM would return the old
row when a row is read in the cycle it is written, and for the first fill of
a row after reset that row was never written. Such a read therefore leaves the
RAM unread and takes the code from the bank's fill register. SECDED decode
comes after that selection, so a bypassed row is checked like any other.

The miss table's READY reaches the tag stage two cycles after the last beat,
because it leaves the miss table through an output register. The head check
looks at that register too. Line i of an entry always sits in tag bank i, so
bank i's update, when valid for the line's index, decides that line's state in
place of the tag stage. A READY update lets the entry read in the cycle after
the last beat. Any other update waits a cycle until the tag stage shows it,
because an ERROR line needs fields that only the tag stage holds and a
PENDING line must not be read. For a miss whose last R beat the miss table
takes in cycle t, this gives:

=====  ==========================================  ==========================
Cycle  Miss table                                  Data store
=====  ==========================================  ==========================
t+1    last beat on the fill port                  beat into the fill
                                                   registers of its 4 banks
t+2    READY in the output register                banks write the beat, the
                                                   head reads it through the
                                                   bypass
t+3    tag stage shows READY                       rows checked
=====  ==========================================  ==========================

The cache unit bench fails if the read comes later than two cycles after the R
beat (case ``fill_to_read`` under ``make test``).

The read stage loads whenever it is free rather than on issue, so the line
states that decide issue drive only the 8 bank read enables and not the 706
flops of the stage.

After a rewind, the check stage holds the head with the refetch watch
(``abt_data_check``). The miss table takes the refetch request some cycles
before it marks the slot PENDING, and until then the tag stage still shows the
old state, which the rewound entry must not read again. The watch keeps the
slot and normally ends when the tag stage shows it PENDING at good state
parity. If the state parity flips in the cycle the PENDING is written, that
never shows, and the refetch's READY later rewrites the state. So the watch
also looks at the update register that the head check reads already, and ends
on the refetch's own READY or ERROR for the slot. It takes that update only
after it has seen the refetch's PENDING for the slot go through the same
register. A refetch for a bad state is taken while a fill may still own the
slot, and that fill's READY or ERROR would otherwise let the rewound entry
through ahead of the refetch. Once the PENDING has gone out nothing else
updates the slot: the rewound entry holds the line, and the refetch entry only
marks a slot that no fill owns.

A refetch that loses its own request word before the PENDING sends none. It
waits for any fill to let go of the slot and closes the line with ERROR and the
data flag (``update_data_error``). The watch ends on that update too, but only
once ``refetch_ready`` has been high in an earlier cycle of the watch. A fill
can close the slot with the same ERROR and data flag while the refetch waits
for it, and that close always reaches the update register while the refetch
entry is still busy, or at the latest in its first free cycle. For the same
reason the tag stage showing ERROR with the data flag does not end the watch.

The bound checker follows the refetch from the ports and asserts that the
watch is clear in the cycle after the refetch's closing update, and that it
only ends after the refetch's PENDING or on its close. The ``data_head`` proof
rebuilds the same wait from the ports and proves that the data store's watch
matches it in every cycle.

Decode (``abt_decode``) turns 16 texels per clock into exact channel values,
including the sRGB table, BC1 to BC5 and the BC7 and BC6H decoders. The filter (``abt_filter``) weights
every texel exactly, with border colours and cube corners folded in, sums each
lane over all passes of its quad without loss and rounds once to FP16. Result
return (``abt_ret``) sends result
beats under result credits, retires warps, and hands faults to the fault
manager (``abt_fault``), which owns the 64-entry fault queue and the 16 park
slots. The registers (``abt_regs``) hold configuration, counters and ``irq``.

The registers also run the three invalidates. Each INVALIDATE bit drives a
pending signal to its unit and stays set until the unit answers with a one-cycle
done. The descriptor cache starts its clear only on a go pulse, which the
registers send once the block is quiet. The texel cache invalidate has no such
pulse, because the tag stage finds its own clear point. The tag stage answers
two cycles after a clear made while the request is pending, whether the clear
point was made for the request or on its own. The TLB gets a single request
pulse and answers once its walks have drained.

Life of a quad
==============

Take a SAMPLE quad on a 256x256 RGBA8 texture with a trilinear sampler and a
lambda of 1.25 on every lane.

1. The front end has stored the beat and issues it when its warp is the
   oldest ready one. The quad carries a tag of warp slot and beat.
2. The descriptor and sampler hit in the cache, and the entries are pinned.
3. The cube front passes the quad through unchanged, apart from forming the
   quad differences.
4. LOD finds N = 1, level 1 and a fraction of 64 for every lane, so the quad
   needs two passes, level 1 then level 2.
5. Addressing computes each lane's 2x2 footprint on level 1. All 16 texels
   fall into two lines in different tag banks and read without a bank clash,
   so the pass is one sub-pass. Level 2 gives the second.
6. The tag stage finds one line READY and one missing. It allocates a way for
   the missing line, marks it PENDING, starts a fill and writes both FIFO
   entries with a reference on every line.
7. The fill translates through the micro-TLB, issues its AR and writes the two
   R beats into the data store about 265 cycles later. The line becomes READY.
8. Meanwhile the tag stage has gone on with later quads. When the quad's first
   entry reaches the FIFO head and its lines are READY, the data store reads
   one word per bank, checks ECC, and passes 16 texels to decode. The entry
   retires and drops its references.
9. The filter multiplies each texel by its bilinear weight times the level
   weight (192 on level 1, 64 on level 2), adds both passes into each lane's
   accumulator, and divides and rounds to FP16 once after the second.
10. Result return sends the beat when it holds a result credit. After beat 7
    of the warp it frees the slot and pulses ``req_credit``.

A quad that needs no texels (empty mask, an error found at the descriptor, or
a cancelled beat) still travels as one null pass, so results stay in order
without any reordering buffer.

The texel cache
===============

A line is 128 bytes, one tile of one level, and a data store row in each of
the 8 banks. The bank of a 32-bit texel is {y[1:0], x[2]}, so any 4x4 window
reads in one cycle whatever its alignment, which covers rotated and mildly
minified bilinear quads. Tags sit in 4 banks chosen by the tile's row and
column parity, and each tag bank has 4 sets of 16 ways. The set is a hash of
the line's full virtual address, so equal-sized textures sampled at the same
coordinates spread over the sets.

Tags are decoupled from data. The tag stage runs ahead by up to 512 FIFO
entries, which covers the roughly 265 cycles of a fill at one sub-pass per
clock. A line is INVALID, PENDING, READY or ERROR, and its reference count
counts the FIFO entries that still need it. A line with references is never a
victim, so data that a queued entry will read cannot be overwritten. Sixteen
ways keep a set from locking up under the 115 or so lines that are pending or
waiting at full fill rate. If it does lock, only the tag stage and what is
above it stop.

The miss table sends every line state change (READY or ERROR when a fill
ends, ERROR when an entry closes on a fault, PENDING when a refetch starts)
from an output register with one copy per tag bank, and each tag bank decodes
its own copy into its 64 lines. Before this register the selection and the
refetch word's SECDED decode drove the update of all 256 line states in one
cycle, and the whole block missed its clock on that net. The tag stage now sees
each change one cycle later, in the order the miss table made them. During
that cycle the line is still PENDING for a fill or an entry close, and a
refetch's line is held by the entry at the FIFO head, so a victim choice cannot
touch it. The clear point waits until the register is empty, and reset empties
it.

A completing burst always takes the output register in the cycle of its last
data write. The refetch's PENDING and an entry close each wait in a held
register of their own and go out in the next cycle without a completing burst,
PENDING first. We used to keep the refetch's AR back until its PENDING had
gone out, but when beats of different IDs interleave a burst can end on every
clock, and behind such a run the AR left more than 100 cycles after the
request. Now the refetch entry hands its PENDING over in the cycle it finds the
slot free and goes straight on to the address lookup and the AR, whatever the
update traffic. PENDING still reaches the tag stage ahead of the refetch's own
READY or ERROR. The refetch's first R beat completes no burst, so the held
PENDING goes out in that cycle at the latest, and a close of the refetch is
not taken while the PENDING waits. The first beat can therefore be written into
the data store a cycle before its PENDING reaches the output register. Nothing
reads the slot then, because after its rewind the data store reads no entry
until the watch ends. A closed fill releases its slot only as its ERROR leaves
the held register, so a refetch that waits for the slot marks it PENDING after
that ERROR and never before it.

The refetch's own close needs the same care. The close engine frees the refetch
entry as it hands the ERROR over, but that ERROR can then wait behind a run of
completing bursts. A second refetch taken in that time would send its PENDING
first, and the data store would take the old ERROR as the close of the new
refetch while its beats and READY were still to come. So the refetch entry
keeps ``refetch_ready`` low while its own ERROR waits in the held register.

The data store still needs the entry ready in the cycle before that ERROR
reaches the output register, and ``refetch_ready`` goes to the watch flops of
the data store, so it must leave the miss table from flops. A completed burst
is only known in its own cycle, so the update module cannot tell a cycle ahead
whether the ERROR will leave. We turn the rule around instead. A held refetch
close leaves only in a cycle with no beat in the R beat register, and the wait
flop (``close_wait_q``) is loaded from the beat that enters that register. The
entry is then ready in exactly the cycle its ERROR leaves. The cost is a few
cycles for the ERROR, and for any fill close behind it, while R beats arrive
back to back.

The clear point takes every line back at once, so it must not come while any
fill or refetch can still write a slot. It used to wait for no line to be
PENDING with good state parity, but one flipped state bit on a line whose fill
was still out hid that line. That happens in an ordinary case: a sub-pass
allocates line A in slot S, then stalls in the lookup stage on a fully locked
set of another tag bank, an invalidate drains the FIFO, and S's state parity
flips while the L2 still holds the fill. The clear made S INVALID, a later
lookup gave S to line B, and the late beats of A landed on it with good ECC.

So the miss table now tells the tag stage directly. Its idle flag
(``miss_idle`` on the line interface) is high only when no fill entry and no
refetch entry is allocated and no close or refetch update is held in the
update module. An entry in CLOSE counts as allocated until its bus error record
has been sent and its ERROR has been handed on, which covers the bus close
queue. The flag leaves the miss table from a register, and its input already
includes the allocation and the refetch request of the same cycle, so the flag
is low from the cycle after either is taken. The tag stage no longer reads line
states for the clear point at all. The "no PENDING line" term was a reduction
over all 256 lines, and every line that is PENDING with good parity belongs to
an allocation that is either in the tag stage's handover register or known to
the miss table, so the flag covers it and the term was dropped. The tag proof
shows this for a watched line.

For a victim picked in cycle t, the window works out as follows. Lookups only
happen while the tag stage is not draining, so no clear point can be taken in
cycle t itself.

=====  ======================================  =================================
Cycle  Tag stage                               Miss table
=====  ======================================  =================================
t      victim written PENDING, handover        flag shows cycle t-1
       register loaded
t+1    handover valid, which holds the clear   takes the allocation (the free
       point off                               count guarantees it), flag shows
                                               cycle t
t+2    handover register empty                 entry allocated, flag low
=====  ======================================  =================================

At the other end, a fill whose last beat is written in cycle u-1 frees its
entry at u, and its READY or ERROR sits in the output register during u, which
holds the clear point off through the update term. The flag in cycle u still
shows the busy entry of cycle u-1. From u+1 the line state is written and the
flag can rise. An entry that closes frees itself in cycle c, its update waits
in the update module's held register in c+1 and in the output register in
c+2, and the flag can rise in c+3. A clear point found in cycle k is applied
at the end of k+1. Lookups are still stopped in k+1 and the FIFO is still
empty, so nothing can be allocated or refetched between the two.

Waiting for the flag cannot hang the block, because every miss entry ends
without help from the tag stage. During the drain the tag stage makes no
lookups, so no fill is allocated, and a refetch can start only for an entry
still in the FIFO, at most two per head entry. A fill entry translates through
the micro-TLB, whose walks go to the MMU port, issues its AR under the
round-robin pick (the bounded-response proof of the miss table bounds this
under a fair environment), and takes its two R beats, which the miss table
never back-pressures. A refetch first waits until the fill that owns its slot
has ended, which needs nothing more, then uses the recorded address or
translates again through the same walk path. An entry that ends in CLOSE is
taken by the close engine, whose bus close queue has a place for every
candidate and shares turns with the round-robin pick, so every record leaves.
The engine waits only for the update register, which a completing burst or a
held PENDING takes ahead of it for a cycle at a time, and for the fault
manager, whose acceptance of miss table records depends on the other record
sources and never on the tag stage. Once the last entry has ended, the flag
rises two or three cycles later and the clear point follows.

The fill channel carries 64 bytes per clock. With 256 cycles of memory latency
that needs about 128 lines in flight, which is why the miss table has 128 fill
entries and the refetch entry is extra. R beats of different IDs interleave and
bursts finish in any order, but the beat order within a burst is fixed, so
each beat is written to its slot as it arrives and no reassembly buffer is
needed.

Decode
======

Decode takes one pass per clock from the data store, 16 bank rows with their
texel references, and hands the filter the channel terms of every texel. Each
texel has its own texel unit (``abt_decode_texel``), which contains:

* the selection of the texel's bits out of its bank row, with BC1 to BC5
  blocks expanded to 8-bit RGBA on the way,
* a BC7 decoder (``abt_decode_bc7``) and a BC6H decoder (``abt_decode_bc6h``),
  each fed the whole row as its block and the texel's index in the block,
* three delay registers, in which the selected word of every other format
  waits while a block format is being decoded,
* the picked word register and the conversion to channel terms (the sRGB
  table, FP16 and R32F).

A pass goes through the registers below, and every format goes through all
of them.

.. list-table:: Decode pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Register contents
   * - 1
     - the pass as the data store sent it (held)
   * - 2 to 4
     - the three stages of the block decoders, or the selected word in the
       delay registers, and the pass record (marks, pass info, fault fields,
       texel references)
   * - 5
     - one 64-bit word per texel (picked): 8-bit RGBA for RGBA8, BC1 to BC5
       and BC7, ``{0x3C00, B, G, R}`` in FP16 for BC6H, the word as read for
       the other formats
   * - 6
     - channel terms in the output skid buffer

Conversion then sees only words it already knows. A BC7 word converts like
RGBA8, through the sRGB table when srgb is set, and a BC6H word converts like
RGBA16F, so the -Inf texel of BC6H_SF16 gets the infinity flags of any
infinite FP16 texel.

The depth is fixed because the filter adds the passes of a quad in the order
they come, and results leave without a reordering buffer. Two textures of
different formats can have passes in decode at the same time. If an RGBA8
pass took three cycles fewer than a BC7 pass, it would either overtake the BC7
pass ahead of it or have to wait behind it, and every format change would
cost a bubble and a hazard check. With one depth there is one valid flag per
register and one stall, the same as for the other units. The price is three
cycles on every quad and the delay registers, 3 x 64 bits per texel beside
three copies of the pass record.

The format and sRGB flag of each register's pass are kept apart from the pass
record, copied once per lane (the kinds), because they select in every texel's
muxes. A texel unit loads only the path of its pass's format in each stage:
the BC7 decoder for BC7, the BC6H decoder for both BC6H formats and the delay
registers for the rest. A decoder therefore holds still while other formats go
by, and its registers always hold the last block pass that reached them, which
is the pass in the same register of the record. Only the 3-way mux of the
picked word follows the decoders' last registers, because their outputs leave
those registers through logic of their own.

The bound checker (``abt_decode_chk``) follows the passes from the ports. It
asserts that they leave in the order they came, each exactly once and with its
own record, that the pass count matches the valid flags and the skid buffer,
that a register loads only when a pass reaches it, that the kinds match the
record in every register, and that unread texels leave with zero colour. It
also asserts that no BC7 or BC6H texel is a NaN, that no BC6H_UF16 texel is
negative or infinite and that BC6H alpha is 1.0.

The filter
==========

Decode hands over every channel as a sign, a 13-bit significand and an
exponent. That holds a UNORM code, an entry of the 13-bit sRGB table and an
FP16 value exactly, and an R32F value takes the fields of R and G, 12
significand bits each. UNORM codes stay integers, and their denominator is
divided out at the end with the rest.

The widths follow from the ranges. A bilinear weight is at most 2^16. A cube
corner gives a third of its weight to each of the other three taps, so every
weight carries a factor 3 and stays an integer, at most 3 * 2^16 (18 bits).
Times a level weight of at most 256 that is 3 * 2^24, 26 bits, and a texel
product is 26 x 13 bits. The accumulator LSB is 2^-24 of weight times value,
the step of an FP16 denormal and of the smallest sRGB entries. The largest
value is a border colour of 65504 scaled by D = 1023, below 2^26, and the
weights of a lane add up to 3 * 2^24 * 16 over a quad, so every sum stays
below 2^80 and the accumulator has 81 bits with the sign. An R32F value below
2^-50 cannot reach the LSB with any weight, so decode flushes it, which keeps
the right shift of a product within 49 bits.

Border taps are not multiplied on their own. Their weights are added per lane
and multiplied once by the border colour, which is then scaled by D as a shift
and a subtract. The 1/(3 N D) at the end is a 16-bit constant from a table of
64 entries.

.. list-table:: Filter pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Register contents
   * - 1
     - the pass, and the border colour read from the filter's copy
   * - 2
     - bilinear weights with the corner folded in, level weights
   * - 3
     - texel weights, border weight per lane, infinity and NaN flags
   * - 4
     - 64 texel and 16 border products (``abt_filter_tap``)
   * - 5
     - R32F products merged, border products times D, shift amounts
   * - 6
     - products aligned to the accumulator (``abt_filter_sum``)
   * - 7
     - sum of the five products of each lane and channel
   * - 8
     - running sum, and the quad total on its last pass
   * - 9
     - magnitude and end constant (``abt_filter_round``)
   * - 10
     - top 16 bits of the magnitude
   * - 11
     - product with the constant
   * - 12
     - FP16 result

Every stage moves in the same cycle, so a pass enters on every clock that the
output skid buffer has room, and a quad's result leaves 12 cycles after its
last pass enters.

Error paths
===========

Data-store words carry SECDED per 64 bits. A single-bit error is corrected on
the way out. A double-bit error, or a bad line state found at the FIFO head,
makes the data store rewind to the failing entry while the refetch entry reads
the line again into the same slot, using the physical address recorded when
the slot's fill issued. The refetch has priority on the AR channel, so a warp
whose line was resident finishes in about 45 + 270 + 7 cycles. The worst case,
a line filled for the warp and then read with a double-bit error, is about 587
cycles, close to the 600-cycle limit, so the hit path must stay near 45
cycles. After two refetches that still fail, the quad's data is lost.

Every FIFO entry's line slots and quad tag also live in a side array of two
SECDED copies. When a payload word is lost, the side array still releases the
lines and names the quad, and the error waits for the quad's last entry so that
exactly one result goes out. The data store ends a quad whose data was lost with
a single pass without texels. That pass still collects the line states of the
quad's remaining entries, so a translation fault or bus error on any line of
the quad decides its status as for any other quad, and only a quad left with
DATA_ERROR gets the FAULT_DATA record, made at its last entry.

Reference counts and miss entries carry SECDED too, because a wrong count
could evict a line in use and a wrong slot could write a fill over another
line. A miss entry that cannot be corrected closes its line as ERROR with a
data flag, and the quads that use it return DATA_ERROR rather than BUS_ERROR.

The FIFO head also checks the tag parity of its lines. A READY line needs no
address and is read as usual. A bad tag is never used as an address, so a
refetch of such a line reads the recorded physical address, and an ERROR line
whose fault would name the tag's VA is refetched the same way. When no address
was recorded, the line is closed with the data flag and a FAULT_DATA record
without an address.

A bus error on a fill makes the line ERROR, and every quad holding it returns
BUS_ERROR. A later lookup treats the ERROR line as a miss, so a transient error
heals on the next use. A translation fault also makes the line ERROR, but the
quad's warp is parked at result return. The front end sets the warp's pointer
back to the faulted beat and holds it, and beats already in flight behind it
are dropped. Software then replays or cancels the warp. Parked warps keep
their slots, so with 16 parked the other 16 slots keep sampling.

Descriptor problems are found before any texel is read. The quad goes on as a
null pass with DESC_ERROR. Parity errors in descriptor entries refetch the
entry while the quad waits, and tag and TLB parity errors simply force a miss.

Stall enables
=============

Before placement nothing is buffered, so a stall enable that reaches every
register of a wide pipeline is one net with thousands of loads. We therefore
stall each wide pipeline on a register and copy that register until no copy
drives more than a few hundred flops. ``syn/fanout.py`` counts the loads
(Synthesis and timing, Fan-out count).

The pipelines end in ``abt_skid_wide``, a two-entry skid buffer whose
``in_ready`` is a registered not-full flag. Both entries load the input
whenever they are free and the output reads the older one, so the next unit's
ready only moves two pointers and never reaches a data enable. The buffer
hands out as many copies of ``in_ready`` as the pipeline asks for, one per
register block, lane or group of 256 bits, and a stage advances on its own
copy. A full buffer stops every stage in the same cycle, and the buffer
holds the one result that was already on its way, so a unit still takes one
quad or pass per clock while the next unit is ready. The buffer takes the
place of the unit's output register, so no latency grows. Wide registers use
``abt_stage_reg``, which loads a payload in groups of 256 bits, each on its
own enable copy.

Synthesis merges flops that have the same inputs, and a keep attribute does
not reach the flops through the slang front end. The copies therefore come
from ``abt_reg_copies``, in which each copy toggles on its own output when the
value changes. No two copies share an input, and its bound checker asserts
that every copy equals the value. A proof that reads a unit with copies must
also read that checker, or its induction sees copies that disagree.

=============  ===========================================================
Unit           Stall and copies
=============  ===========================================================
Cube front     Output skid buffer. One copy per register block or delay
               stage of each lane's face unit, one per difference adder,
               one per group of 256 band bits in each stage and one for the
               delay RAM. The exit mux takes its selects per group from
               copies of the direct and short flags and from a cube flag
               stored once per group in each delay RAM entry.
LOD            Output skid buffer. One copy per lane stage, three per stage
               of the quad fields and one for the valid flags.
Addressing     Skid buffer in front of the splitter. One copy per stage of
               each of the eight axis units, per side stage, per stage and
               lane of the footprint unit, and per token group of the
               sequencer. The splitter loads its pass in groups of 192 bits,
               each on its own copy of its valid flag and of the output
               buffer's ready.
Decode         Output skid buffer. The entry and record registers load in
               groups of 256 bits, each texel unit takes one copy per
               decoder stage and each lane one for its picked words. The
               format and sRGB flag are copied per lane in every register
               for the select and convert muxes of its texels.
Filter         Output skid buffer, which also holds the entries to unpin.
               One copy per block of each tap, sum and round unit (the sum
               aligns each term on its own), per stage of the pass fields
               and the end stages, per half of the weights, and per group of
               the input pass and of the texel terms.
Footprint      The prefetch buffer loads in groups of 256 bits, each on its
FIFO           own copies of the buffer count and the landing flag, so the
               data store's advance and rewind reach each group through one
               gate of its own.
=============  ===========================================================

The front end has no stalling pipeline, but its slot state used to load on
nets decoded from the request and retire ports. A new warp's row of the
ordering matrices now loads on a per-slot enable and a retiring slot clears
its column on its own bit of the retire mask. The oldest slot's pointer,
warp id, lane masks and cancel bit are selected with the one-hot oldest
vector, so the encoded pick only addresses the request RAM. The request
RAM's write buffer takes the write port on every cycle, because it always
drains in the next one, and only its valid flag follows a collision. The
drain flags, the bank of the read and the RAM stage's cancel and empty flags
are copied per group of 256 code bits or per lane for the muxes they select.


Unreset state
=============

Every control flop is reset, and every wide data register, pipeline stage and
RAM word is not. A register without a reset is read only under a reset flag
that says it was loaded: a valid bit, an occupancy count, an entry state or an
owner bit. A RAM word is read only after it has been written since reset. We
read every RTL file of the block against that rule, register by register, and
the table below gives the result for each group of files. The benches start
their unreset flops from Verilator's random values (``--x-initial unique`` and
``+verilator+rand+reset+2``), the top level on every seed of the runner, and
chosen cases run alone on more seeds (Random initial values in the test plan).

The read found three places that broke the rule, all fixed. The cube front's
delay RAM was read on every advance from reset, so its first reads returned
words that were never written. Their data reached the exit selects only while
the exit valid was low, and a flag now holds the read enable off until the
word it reads exists (``a_delay_read_written`` checks it). A refetch whose
request word failed its check in the lookup stage still sent a translation
request. Its answer would have come back to the next refetch that waited for a
translation. The translation request is now gated by the same stop as the AR
(``unit:miss:refetch_lost_before_translation``). The third was in the
testbench and the checkers rather than the RTL. The reset was deposited after
the first clock edge, and the reset rules written as ``!rst_n |=> ...`` were
checked on the first edge against an antecedent from before the simulation
started, so some seeds stopped in a checker at time zero.

The read also found a border colour read and a data bank read that broke the
rule without reaching anything. The filter read its border colour RAM for
every pass, at sampler entries that might never have been written, and now
reads it only for a non-null pass with a border texel
(``unit:filter:unwritten_border_entries``). A data bank read the RAM row that
its fill register was writing in the same cycle, and for the first fill of a
row after reset that word had never been written. The bypass replaced it, and
the bank now leaves the RAM unread in that cycle.

======================  ==================================  ==========================================
Files                   Registers and RAMs without reset    What the read waits for
======================  ==================================  ==========================================
``abt_fe``,             slot warp ids and masks, prefetch   slot valid or the one-hot oldest pick, an
``abt_fe_reqram``       indices, stage fields, write        issued beat below the accepted count, the
                        buffer, request RAM                 buffer valid, the stage valid
``abt_dsc*``            read stage, payload and level       the read valid, an entry state that only a
                        RAMs, entry states, pin entries,    fill sets, the pin flag, slots in issue or
                        fetch slots, fill and level         wait, a level step reached through start
                        registers, hints                    (its running sum is cleared at each start)
``abt_cube*``,          stage registers, delay and band     each stage's valid flag, and for the delay
``abt_lod*``,           registers, the delay RAM            RAM a reset flag that says its word exists
``abt_fp32_*``
``abt_addr*``           sequencer token, side and stride    the token and side valid flags, the
                        registers, axis and footprint       footprint valid, the splitter's pass valid
                        stages, splitter pass and masks
``abt_tag``,            tags and tag parity, stage          the way's valid bit (state, counts, kill
``abt_tag_bank``        payloads, way and allocation        and pin of invalid ways are reset), the
                        registers                           stage valid flags, an allocated slot
``abt_fpfifo``          payload and side RAMs, prefetch     the write pointer, the landing flag, the
                        buffer slots                        buffer count
``abt_miss*``           fill entry words, refetch request   an allocated entry, a refetch state other
                        word, slot copy and address, AR,    than free (the owner query is used only in
                        route and queue registers, slot     its owner state), the recorded-address
                        address RAM                         valid bit, the beat valid, a queue count
``abt_utlb``            entries, spare and resolve          the entry valid bits, a walk that is not
                        registers, walk fields, waiters     free, the waiter count
``abt_fault``           park slot fields, commands, queue   the park valid, a pending command, the
                        RAM                                 queue count (REG masks free park slots)
``abt_data*``           fill registers, data banks, read    READY lines only (never border, corner or
                        and check stages, pass assembly     ERROR texels), the check stage's go, the
                                                            watch open flag, the first retired
                                                            sub-pass of a pass
``abt_decode*``,        held texels, pipelines, decoder     their valid flags, and in decode also the
``abt_filter*``         stages and delay registers, end     format of the pass (only its own path
                        registers, border colour RAM        loads and is picked), colours of unused
                                                            texels cleared, a non-null pass with a
                                                            border texel for the border RAM
``abt_regs``,           skid data, done tag                 the head or done valid (unmapped addresses
``abt_ret``                                                 read zero with PSLVERR)
``rtl/lib``             FIFO, skid and stage data, RAM      the valid or occupancy that the reset
                        words, macro row select             pointers give, a read before the data
======================  ==================================  ==========================================

Bound checkers assert the RAM rules where a bench can break them:
``a_read_written`` in the footprint FIFO, ``a_row_read_written`` in the data
store and ``a_ram_read_written`` in each of its banks (on the RAM's own
ports), ``a_border_read_written`` in the filter, ``a_delay_read_written`` in the
cube front, and ``a_entry_tag_written`` and ``a_hit_tag_written`` in the tag
banks. ``a_free_quiet`` says that a free refetch entry asks for nothing.
