=============
Design review
=============

Before any design work the plan was worked through case by case by engineers
who had no part in it, looking for faults they could show with a concrete
case. Each fault below was fixed in the plan before the RTL was written. The
last column names the test that covers the row, as ``make test`` prints it.
Rows DR-19 to DR-23 come from the same kind of review of the changes made
after the first build (the exact filter, descriptor prefetch, the texel cache
clear point and the two recovery measurements), rows DR-24 to DR-26 from a
review of the registered line update, and rows DR-27 to DR-29 from the tests
and the tag pipeline model of the refetch order that followed it.

.. list-table:: Faults found in the plan
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Cube LOD was taken before the face was chosen. Quad directions
       (4, 0, 0), (4, 0, -0.05), (4, 0.05, 0), (4, 0.05, -0.05) on 256x256
       faces gave a lambda of about 2.68 instead of 0.68, and lambda changed
       when the direction was scaled. Gradients and the anisotropy axis were
       wrong the same way.
     - high
     - A cube front stage ahead of LOD selects each lane's face and forms face
       coordinates and face-space derivatives from the quad differences or
       the direction gradients.
     - ``top:test_review:test_cube_lod_scaled_directions``
   * - DR-2
     - The border colour did not travel past the footprint FIFO, so a
       CLAMP_TO_BORDER quad with a blue border followed by one with a black
       border could not be told apart at the filter.
     - high
     - Every FIFO entry carries its sampler entry, the filter keeps its own
       64-entry copy of the border colours, and sampler entries stay pinned
       until the quad's result leaves the filter.
     - ``top:test_review:test_border_back_to_back``
   * - DR-3
     - With 32-bit banks, RGBA8 windows starting on an odd column split.
       Rotated 1:1 quads split about 21% of the time (0.83 quads per clock)
       and 1.5:1 minified quads about 25%.
     - medium
     - Banks are two 64-bit words wide, each with its own SECDED, and a 32-bit
       texel's bank is {y[1:0], x[2]}. Every 4x4 window reads in one cycle.
     - ``top:test_perf:test_bilinear_throughput``
   * - DR-4
     - The set hash used only tile, level and layer. Sixteen 8x4 icons, or
       equal-sized camera frames, sampled at equal coordinates all fell into
       one set and thrashed at about 0.23 quads per clock.
     - medium
     - The set is a hash of the line's full virtual address.
     - ``top:test_perf:test_bilinear_throughput_16_textures``, which reports
       its figure against the 0.9 target without asserting it
   * - DR-5
     - With 8-way sets and a busy fill channel, about 113 locked lines over 32
       sets left some set fully locked about every 86 cycles, holding the R
       channel at 76% to 81%.
     - high
     - Each tag bank has 4 sets of 16 ways.
     - ``top:test_perf:test_axi_read_utilisation``
   * - DR-6
     - A power-of-two probe count missed the Vulkan equations. At an
       anisotropy of 3, rounding up gave 153.0 instead of 127.5 (25 codes
       off), and rounding down moved lambda by 0.585.
     - high
     - N = ceil(eta) from 1 to 16 within max_aniso, probes at
       i/(N+1) - 1/2 with weight 1/N, from tables with 16 fraction bits.
     - ``top:test_review:test_accuracy_every_probe_count``
   * - DR-7
     - Reserving one of the 128 miss entries for refetches left only 127
       fills in flight.
     - medium
     - 128 fill entries plus a refetch entry with ARID 0x80.
     - ``top:test_ordering:test_fills_outstanding``,
       ``top:test_ordering:test_reset_many_fills``
   * - DR-8
     - A double-bit error on a line filled for the same warp took
       50 + 265 + 290 + 7 = 612 cycles from acceptance, over the 600-cycle
       target.
     - high
     - The refetch reads the recorded physical address, and its AR is taken
       5 cycles after detection whatever other fills and line updates are in
       flight. Only a busy refetch entry, a fill that owns the slot, a bad
       recorded address or a low ARREADY can hold it. The hit path stays
       near 45 cycles, and the test measures 591 cycles for the worst case.
     - ``top:test_ecc:test_data_double_bit_resident``,
       ``top:test_ecc:test_data_double_bit_fill``,
       ``top:test_ecc_rate:test_data_error_rate``,
       ``top:test_refetch_timing:test_refetch_ar_after_detection``
   * - DR-9
     - The refetch had to translate again. With a busy TLB and 8 walks
       outstanding it waited one or two walk times, for 546 to 802 cycles.
     - medium
     - The physical address of every slot is recorded at AR issue (256
       entries with parity), and the refetch skips translation.
     - ``top:test_ecc:test_data_double_bit_busy_tlb``
   * - DR-10
     - A double-bit error in a FIFO entry lost its line slots. Their
       reference counts never drained, a set eventually locked and every warp
       hung, and the warp never drained, so replay never started.
     - high
     - Line slots and the quad tag are kept in a separately protected side
       array. A payload error releases the lines and returns DATA_ERROR.
     - ``top:test_parity:test_fifo_payload_first_pass``,
       ``top:test_parity:test_fifo_payload_last_pass``
   * - DR-11
     - A parity flip of a READY line's state left it neither READY nor ERROR,
       so the data store waited at the head forever. A PENDING state flipped
       to READY let it read the previous line's data with good ECC.
     - high
     - The data store checks the state parity of the head entry's lines and
       treats a bad state as a double-bit data error, refetching into the
       same slot.
     - ``top:test_parity:test_state_parity_at_head``,
       ``top:test_parity:test_state_parity_fill_in_flight``
   * - DR-12
     - A parked warp's unissued beats could be issued twice or read before
       they arrived. Replay issued beats 2 to 7 again while beats 4 to 7 were
       still waiting for normal issue, and a cancel freed the slot before
       beats 6 and 7 arrived.
     - high
     - Each warp has a next-beat pointer and a hold bit. Only accepted beats
       of warps not on hold are issued, REPLAY clears the hold, and CANCEL
       turns every remaining beat, including later arrivals, into a null
       XLATE_FAULT quad.
     - ``top:test_park:test_park_beats_unsent``,
       ``top:test_park:test_park_paused_shader``,
       ``top:test_park:test_park_cancel_beats_arriving``,
       ``top:test_park:test_park_invalidate_pending``

The review also checked credit flow, result order, hits on pending lines, the
same-set bypass, reference counting against fills and reads, deadlock in
normal traffic, and the arithmetic of the fill bandwidth, storage sizes and
tile sizes, and found no fault there.

Second reading
==============

A second reading of the fixed plan found six more cases. Each is now settled by
a rule in the interface specification.

.. list-table:: Cases from the second reading
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - Id
     - Failing case
     - Severity
     - Rule now in the specification
     - Covered by
   * - DR-13
     - Two warp slots with the same shader warp id could be reordered when the
       older one parks after a fault, so the shader would see the younger
       warp's results first.
     - high
     - No beat of a warp slot is issued while an older slot that has not
       returned its beat 7 holds the same warp id.
     - top:test_ordering:test_same_warp_id_across_park
   * - DR-14
     - On a bad line state the refetch used the slot's recorded physical
       address, which could still belong to the line that held the slot
       before, so another line's data was fetched.
     - high
     - A slot's recorded address is invalid from allocation until its fill's
       AR issues. The data store waits until no fill owns the slot, and when
       the address is invalid it refetches through the normal miss path with
       a translation.
     - top:test_parity:test_state_parity_reused_slot,
       top:test_model_cases:test_stale_slot_address_refetch
   * - DR-15
     - Reference counts and the slot and address fields of miss entries had no
       protection, so one flipped bit could evict a line in use or write a
       fill into the wrong slot.
     - high
     - Both carry SECDED. An uncorrectable count locks the line until a texel
       cache invalidate. An uncorrectable miss entry drops its fill, and the
       line's quads return DATA_ERROR. Both count META_ERROR.
     - top:test_parity:test_reference_count_errors,
       top:test_parity:test_miss_entry_double_bit
   * - DR-16
     - A payload error in a FIFO entry that was not the last of its quad lost
       the quad's end, so the quad returned no result or two.
     - high
     - The side array carries the end-of-pass and end-of-quad marks. The error
       is held until the end-of-quad entry, and exactly one DATA_ERROR result
       is sent.
     - top:test_parity:test_fifo_payload_first_pass,
       top:test_parity:test_fifo_payload_last_pass,
       top:test_model_cases:test_fifo_payload_error_end_of_quad
   * - DR-17
     - LOD, level and probe count were taken per quad, so lanes of a cube quad
       on different faces, or of a quad with per-lane gradients, filtered at
       the wrong level.
     - high
     - Level, fraction, N and the major axis are per lane. A quad runs the
       largest N of its lanes, and each lane takes part only in its own
       probes and levels.
     - top:test_random:test_random_anisotropic, unit:lod
   * - DR-18
     - The 600-cycle budget assumed an isolated warp. With all 32 slots full,
       the affected warp also waits for the warps ahead of it.
     - medium
     - The limit is held on two measurements: an isolated warp from acceptance
       of beat 0 to its last result, and the streaming error-rate run with
       every slot busy from the detection of the error to the warp's last
       result. DR-20 gives the case that neither bounds.
     - top:test_ecc:test_data_double_bit_fill,
       top:test_ecc_rate:test_data_error_rate
   * - DR-19
     - Rounded fixed-point weights miss the 2-ULP target. In an RGBA16F
       trilinear sample with level fraction 1/256 and coarse sub-texel
       fractions 1/256, a coarse texel of 16384 has weight 2^-24 beside texels
       of 0.25, and a 16-bit weight drops it (0x3400 for 0x3404). An R32F
       texel cut to a 16-bit significand loses the cancellation between 1.0
       and -(1 - 2^-13 - 2^-20) at alpha one half (0x0400 for 0x0408).
     - high
     - No weight is rounded. The bilinear and level weights multiply exactly
       into 25 bits, every texel is multiplied exactly, the products of a lane
       and channel are summed in an 81-bit accumulator over the whole quad,
       and 1/(3 N D) is applied once at the end before one FP16 rounding.
     - top:test_review:test_small_coarse_weight_rgba16f,
       top:test_review:test_r32f_cancellation,
       top:test_review:test_accuracy_every_probe_count,
       unit:filter:review_rounded_weights
   * - DR-20
     - The recovery budget counted passes, but the data store takes one
       sub-pass per clock. A 16x anisotropic trilinear warp whose lanes sit 16
       texels apart splits every pass and has up to 512 sub-passes, so an
       error in its first sub-pass takes about 811 cycles to recover, and a
       second error in the same warp adds about 270.
     - high
     - The 600-cycle target is held on the isolated warp and on the streaming
       rate run. A warp that takes longer than 600 cycles without any error,
       such as the anisotropic one, is held to the time the error adds: its
       last result may come at most 600 cycles later than in the same run
       without the injection. Its time from detection is still reported.
     - top:test_ecc_rate:test_anisotropic_recovery
   * - DR-21
     - An empty footprint FIFO did not mean that no reference was
       outstanding. A sub-pass between its lookups and its FIFO write kept
       its hit while the clear wiped its reference, so its line could be
       evicted and later read as another tile with status OK. A sub-pass
       stalled at the tag stage holding a hit on line A saw A invalidated, and
       the data store then waited for A forever.
     - high
     - The clear point comes only when the FIFO is empty, no sub-pass is
       between its lookups and its FIFO write, no allocation is being handed
       over and no line is PENDING. A sub-pass stalled in the lookup stage
       gives its references back through the clear and repeats its lookups.
       The same point clears uncorrectable counts, and the tag stage makes one
       by itself for a set that stays locked.
     - top:test_model_cases:test_invalidate_with_quad_stalled_at_tag,
       top:test_model_cases:test_invalidate_with_hit_held_at_tag,
       top:test_model_cases:test_bad_count_cleared_under_traffic,
       top:test_model_cases:test_locked_set_clears_without_invalidate,
       unit:cache:invalidate_with_sub_pass_stalled
   * - DR-22
     - A descriptor prefetch outlived the descriptor invalidate. A prefetch in
       flight when software rewrote a descriptor and invalidated returned the
       old descriptor after the clear and filled a valid entry, so later warps
       sampled the old texture with status OK.
     - high
     - After its go the descriptor cache starts no fetch and waits until every
       fetch in flight, prefetches included, has returned. Only then does it
       clear the valid bits, so their data is dropped. Hints that arrive
       meanwhile start after the clear.
     - top:test_prefetch:test_rewrite_during_prefetch,
       unit:dsc:rewrite_during_prefetch
   * - DR-23
     - Prefetch turned one failed descriptor fetch into several fault
       records, including records for beats with no active lane or of
       cancelled warps, and could fill the fault queue faster than the
       one-record rule allows.
     - medium
     - The front end hints only beats with an active lane of warps that are
       not cancelled. A failed prefetch writes no record and fills no entry.
       The quad's own lookup fetches again and records the failure once.
     - top:test_prefetch:test_failed_prefetch_records,
       unit:dsc:prefetch_masked_and_failed, unit:ctrl:prefetch_hints

Review of the registered line update
====================================

The line update sent from a register in the miss table, the data store's early
read of a line whose READY is still in that register, the per-bank fill
registers with their write-to-read bypass, the bus close queue and the clear
point as built were worked through by an engineer who had no part in them,
with the requirements, the plan and the interface and microarchitecture
documents. The cases hunted were errors, limits and mode changes that meet the
update register.

.. list-table:: Faults found in the registered line update
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-24
     - The clear point waited only for lines that were PENDING with good
       state parity. A sub-pass allocates line A in slot S and stalls in the
       lookup stage on a fully locked set of another tag bank. Software
       writes INVALIDATE.TEXEL_CACHE, the FIFO drains, and one bit of S's
       state flips while fill F is held by the L2. The clear point is taken
       with F outstanding, S becomes INVALID with a zero count, and a later
       lookup picks S as the victim for line B. F's beats and READY then land
       on S, and B's quads filter A's texels, which carry good ECC.
     - high
     - The miss table sends the tag stage a registered flag that no fill,
       refetch or close entry is allocated, taken from its own entry flags,
       and the clear point waits for it instead of reading line states. Every
       miss entry ends without help from the tag stage, so the wait cannot
       hang.
     - top:test_clear_point:test_clear_point_waits_for_fill,
       unit:cache:clear_waits_for_hidden_pending,
       unit:cache:miss_table_clear_waits_for_hidden_pending, unit:miss:idle_flag,
       make model (tag_pipeline_wait)
   * - DR-25
     - A refetch's PENDING waits in the update register behind a run of
       READYs when many fills end on consecutive cycles. The data store held
       its head until the tag stage showed that PENDING, or ERROR with the
       data flag, at good state parity. A state flip in the cycle PENDING
       lands, followed by the refetch's READY, left the watch set and the head
       waiting forever.
     - medium
     - The watch also ends on the refetch's own READY or ERROR for the
       watched slot in the update register, counted only after the refetch's
       PENDING has gone through it, because a fill that still owned the slot
       closes it first.
     - top:test_clear_point:test_refetch_watch_ends_on_close,
       unit:cache:refetch_watch_state_flip_at_pending,
       unit:cache:miss_table_refetch_watch_state_flip,
       unit:cache:miss_table_refetch_waits_past_fill
   * - DR-26
     - The bypass returns the registered fill rather than the RAM's output,
       so an error injected inside the RAM model would be lost on a bypassed
       read and the isolated recovery would run no refetch.
     - none
     - None needed. The testbench injects into the bank's fill register
       while it holds the write, and the isolated test asserts DATA_DBE 1,
       REFETCH 1 and one refetch AR.
     - top:test_ecc:test_data_double_bit_fill
   * - DR-27
     - The refetch AR waited until the refetch's PENDING had left the miss
       table's update register, and every completed burst went out ahead of
       it. Behind 128 fills ending on consecutive cycles the AR left about
       110 cycles after detection, and the streaming figure, which counted
       from the AR, hid the delay.
     - medium
     - The PENDING is taken into a held register of its own at once and the
       AR no longer waits for it. It goes out at the latest with the
       refetch's first R beat, which completes no burst, so it still lands
       before the refetch's READY or ERROR. A closed fill frees its slot only
       as its ERROR leaves. The AR leaves 5 cycles after detection, and the
       tests take detection from the data store.
     - top:test_refetch_timing:test_refetch_ar_after_detection,
       unit:miss:refetch_under_updates, make formal (miss)
   * - DR-28
     - Two faults in one refetch. A refetch whose request word became
       uncorrectable before its PENDING closes its line with ERROR and the
       data flag, and a state flip as that ERROR lands left the head waiting
       forever. A fill that closes its slot with ERROR and the data flag
       while a bad-state refetch waits for the slot ended the refetch's watch
       early.
     - medium
     - The data modport carries the update's data flag, and the watch ends
       only on the refetch's own PENDING, its own close after the PENDING, or
       an ERROR with the data flag once the refetch entry has been free, read
       from the update register.
     - top:test_refetch_timing:test_refetch_word_lost_before_pending_state_flip,
       unit:cache:miss_table_refetch_lost_state_flip,
       unit:cache:refetch_waits_past_fill_data_error_late_pending,
       make model (tag_pipeline_refetch)
   * - DR-29
     - With the order of DR-27, a refetch R1 that lost its request word after
       its PENDING has its ERROR held behind fill closes while its entry is
       already free. A second state flip on the line starts refetch R2, whose
       PENDING goes out ahead of R1's ERROR. The head ends R2's watch on R1's
       ERROR, returns DATA_ERROR and releases the line, and R2's READY lands
       on a slot the miss table no longer owns.
     - high
     - The refetch entry is not ready while its own ERROR waits in the held
       close register, so R2 is taken only as that ERROR leaves. The ready
       comes from a flop, so a held refetch close leaves only in a cycle
       without a beat in the R beat register, and the flop is loaded from
       the beat that enters it.
     - top:test_refetch_timing:test_second_refetch_ahead_of_held_close,
       unit:miss:refetch_close_held, unit:miss:refetch_fault_close_held,
       make formal (miss)

The same review worked through the early read two cycles after a last beat,
reads while a bank writes another row or the same row, victim choice, the
clear point and a release meeting an update of the same slot with good parity,
a state flip under a READY in the register, bus-error and translation-fault
closes with the order of their LINE_BUS records, and a reset with 128 fills and
a refetch outstanding, and found no fault there.

Review of BC6H and BC7
======================

The plan for the BC6H and BC7 formats was worked through by an engineer who
had no part in it, with the requirements, the whole plan and the interface and
microarchitecture documents, on ordinary traffic, limits and budgets.

.. list-table:: Faults found in the BC6H and BC7 plan
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-30
     - The plan said neither format yields an infinity, but a BC6H_SF16 block
       with 16-bit endpoints decodes -32768 to ``0xFC00`` (negative infinity),
       as the Direct3D decoder does, for endpoints 0x8000 and 0x8000, or
       -32768 and -32767 with a weight below 32. A decoder built to the
       plan's text drops the infinity and reads exponent 31 as 65536, so a tap
       of weight 1/4 adds -16384 and the pixel is finite and wrong.
     - medium
     - The specification states the one negative infinity and that the texel
       takes the RGBA16F infinity path and the filter's flags.
     - unit:bptc:bc6h_negative_infinity,
       top:test_bptc:test_negative_infinity_bilinear
   * - DR-31
     - Every decode stage adds a cycle to every hit. BC6H built naively needs
       five or six stages at 3,125 ps, which would take the isolated recovery
       from 591 to about 597 cycles against the limit of 600.
     - medium
     - Decode grows by at most four stages, with one fixed depth for every
       format. It grew by three (``BPTC_STAGES``), and the isolated recovery
       is measured for RGBA8, BC7 and BC6H warps.
     - top:test_ecc:test_data_double_bit_fill,
       top:test_ecc:test_data_double_bit_fill_bc7,
       top:test_ecc:test_data_double_bit_fill_bc6h
   * - DR-32
     - The only served decoder named for the cross-check clamps BC6H to
       [0, 1] and 8 bits, so a sign error, any value above 1.0 or an error of a
       few ULP would pass it.
     - medium
     - BC6H is compared as raw FP16 bits against a second decoder written
       from the specification by another verifier. The clamping decoder
       checks BC7 only.
     - unit:bptc:bc6h_model_against_second,
       unit:bptc:bc6h_second_hand_blocks, unit:bptc:model_against_pillow

The same review worked a BC7 bilinear quad across four blocks (banks 0, 1, 4
and 5, no split), a wrap seam on a level of odd block width, both reserved-mode
codings, srgb on BC6H, BC6H_UF16 at its largest value, a double-bit error on a
BC7 line (the rewind is before decode), and stalls and credits with the deeper
decode, and found no fault there.
