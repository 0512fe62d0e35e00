# Mutants

These are deliberate test bugs. Each row is one line of the RTL changed on a
copy of the tree by dv/mutants/run.py, never in the product. A row is killed
when its test fails, including by the testbench's cycle watchdog. A build
error or a wall-clock time-out is not a kill.

The test is a unit bench (unit:<bench>, dv/unit/<bench>) or a top-level
module (top:<module>, dv/tb/tests/<module>.py). Every test also runs on an
unchanged copy, and only a test case that passes there counts as a kill.
A row first runs the case named in its result column, and the whole test
runs when that case passes, or fails on the unchanged copy as well.
`make mutants` runs every row and `make mutants MUTANT_UNITS="fe ret"` the
rows of the named units. The lines were drawn by dv/mutants/draw.py, and a
later draw only adds rows. A row that does not build or whose line is gone
moves to the list at the end.

| Id | Location | Kind | Operator | Old text | New text | Test | Result |
|---|---|---|---|---|---|---|---|
| M01 | rtl/units/abt_dsc.sv:626 | control | invert-rhs | `samp_valid[read.samp_entry] <= 1'b0;` | `samp_valid[read.samp_entry] <= ~(1'b0);` | unit:dsc | line gone |
| M02 | rtl/units/abt_regs.sv:293 | control | or-to-and | `status[3] = texel_pending \|\| desc_pending \|\| tlb_pending;` | `status[3] = texel_pending && desc_pending \|\| tlb_pending;` | unit:ctrl | killed by unit:ctrl:inv_busy_per_bit |
| M03 | rtl/units/abt_fpfifo.sv:205 | control | not-drop | `if (!rd.rewind) begin` | `if (rd.rewind) begin` | unit:cache | line gone |
| M04 | rtl/units/abt_addr_split.sv:79 | control | eq-to-ne | `last_take = (remaining & ~take) == '0;` | `last_take = (remaining & ~take) != '0;` | unit:addr | killed by unit:addr:test_one_texel_level |
| M05 | rtl/units/abt_dsc_level.sv:86 | control | invert-rhs | `step <= STEP_IDLE;` | `step <= ~(STEP_IDLE);` | unit:dsc | killed by unit:dsc:hits_and_fills |
| M06 | rtl/units/abt_miss_refetch.sv:232 | control | invert-rhs | `state_q <= REFETCH_CLOSE;` | `state_q <= ~(REFETCH_CLOSE);` | unit:miss | killed by unit:miss:refetch_lost_before_pending |
| M07 | rtl/units/abt_miss_route.sv:119 | control | or-to-and | `assign beat_drop = (fill_beat && (entry_drop_held \|\| ref_bad)) \|\| (refetch_beat && refetch_drop);` | `assign beat_drop = (fill_beat && (entry_drop_held && ref_bad)) \|\| (refetch_beat && refetch_drop);` | unit:miss | line gone |
| M08 | rtl/units/abt_tag.sv:95 | control | and-to-or | `assign compare_move = compare_valid_q && (!lookup_valid_q \|\| lookup_advance);` | `assign compare_move = compare_valid_q \|\| (!lookup_valid_q \|\| lookup_advance);` | unit:cache | killed by unit:cache:same_line_twice |
| M09 | rtl/units/abt_miss_route.sv:107 | control | eq-to-ne | `assign refetch_beat = valid_q && (id_q == ARID_REFETCH) && refetch_wait;` | `assign refetch_beat = valid_q && (id_q != ARID_REFETCH) && refetch_wait;` | unit:miss | killed by unit:miss:refetches |
| M10 | rtl/units/abt_cube.sv:276 | control | minus-to-plus | `if (short_valid[DIFF_READY-1]) begin` | `if (short_valid[DIFF_READY+1]) begin` | unit:lod | line gone |
| M11 | rtl/units/abt_dsc.sv:308 | control | not-drop | `end else if (!samp_hit) begin` | `end else if (samp_hit) begin` | unit:dsc | killed by unit:dsc:hits_and_fills |
| M12 | rtl/units/abt_cube.sv:276 | control | eq-to-ne | `assign exit_cube = (delay_out.tex.view == VIEW_CUBE) && !delay_out.null_quad && (delay_out.status == STATUS_OK);` | `assign exit_cube = (delay_out.tex.view != VIEW_CUBE) && !delay_out.null_quad && (delay_out.status == STATUS_OK);` | unit:lod | line gone |
| M13 | rtl/units/abt_regs.sv:353 | control | not-drop | `assign pslverr = access && !mapped;` | `assign pslverr = access && mapped;` | unit:ctrl | killed by unit:ctrl:reset_values |
| M14 | rtl/units/abt_miss_route.sv:143 | control | invert-rhs | `assign fill_valid = fill_valid_q;` | `assign fill_valid = ~(fill_valid_q);` | unit:miss | line gone |
| M15 | rtl/units/abt_miss_pick.sv:27 | control | invert-rhs | `first_any = INDEX_W'(bit_index);` | `first_any = ~(INDEX_W'(bit_index));` | unit:miss | killed by unit:miss:fills |
| M16 | rtl/units/abt_lod_lane.sv:164 | data | invert-rhs | `s1_log <= deriv_log;` | `s1_log <= ~(deriv_log);` | unit:lod | killed by unit:lod:test_magnification_and_minification |
| M17 | rtl/units/abt_filter_fp_pkg.sv:313 | data | invert-rhs | `packed_value = {5'd0, wide[MANT_W+10:MANT_W+1]};` | `packed_value = ~({5'd0, wide[MANT_W+10:MANT_W+1]});` | unit:filter | line gone |
| M18 | rtl/lib/abt_fp32_add.sv:183 | data | invert-rhs | `sum = {s2_sign, 31'd0};` | `sum = ~({s2_sign, 31'd0});` | unit:lod | killed by unit:lod:test_cube_zero_derivatives |
| M19 | rtl/units/abt_cube_face.sv:140 | data | invert-rhs | `select.sc_negate = point[2][31];` | `select.sc_negate = ~(point[2][31]);` | unit:lod | killed by unit:lod:test_cube_faces |
| M20 | rtl/units/abt_filter_fp_pkg.sv:267 | data | zero-to-one | `found = 1'b0;` | `found = 1'b1;` | unit:filter | line gone |
| M21 | rtl/units/abt_miss_refetch.sv:311 | data | minus-to-plus | `pa_code[ECC_DATA_W-1:LINE_PA_W]};` | `pa_code[ECC_DATA_W+1:LINE_PA_W]};` | unit:miss | waived: the line only feeds the lint sink unused_bits, which has no load, so no output can change |
| M22 | rtl/lib/abt_fp32_mul.sv:31 | data | invert-rhs | `assign exp_a = a[30:23];` | `assign exp_a = ~(a[30:23]);` | unit:lod | killed by unit:lod:test_cube_faces |
| M23 | rtl/units/abt_cube_recip.sv:50 | data | invert-rhs | `assign seed_fraction = RECIP_SEED[value[22:22-RECIP_INDEX_W+1]][RECIP_SEED_W-2:0];` | `assign seed_fraction = ~(RECIP_SEED[value[22:22-RECIP_INDEX_W+1]][RECIP_SEED_W-2:0]);` | unit:lod | killed by unit:lod:test_cube_faces |
| M24 | rtl/units/abt_data_pass.sv:179 | data | invert-rhs | `pass_emit = pass_next;` | `pass_emit = ~(pass_next);` | unit:cache | killed by unit:cache:same_line_twice |
| M25 | rtl/units/abt_addr_coord.sv:181 | data | invert-rhs | `part_low_1 <= PART_W'(probe_pos[PROBE_POS_W-2:0]) * PART_W'(step[HALF_MANT_W-1:0]);` | `part_low_1 <= ~(PART_W'(probe_pos[PROBE_POS_W-2:0]) * PART_W'(step[HALF_MANT_W-1:0]));` | unit:addr | killed by unit:addr:test_anisotropic_trilinear |
| M26 | rtl/units/abt_decode_texel.sv:231 | data | invert-rhs | `color = '0;` | `color = ~('0);` | unit:filter | killed by unit:filter:nearest_formats |
| M27 | rtl/units/abt_utlb.sv:347 | data | invert-rhs | `assign mmu_req_id = mmu_req_id_q;` | `assign mmu_req_id = ~(mmu_req_id_q);` | unit:utlb | killed by unit:utlb:hits_and_page_sizes |
| M28 | rtl/lib/abt_fp32_add.sv:179 | data | invert-rhs | `sum = s2_special_value;` | `sum = ~(s2_special_value);` | unit:lod | killed by unit:lod:test_special_values |
| M29 | rtl/units/abt_fe.sv:404 | data | invert-rhs | `assign unused = ram_single_error ^ out_in_ready ^ fault_in_ready ^ (^fault_count);` | `assign unused = ~(ram_single_error ^ out_in_ready ^ fault_in_ready ^ (^fault_count));` | unit:ctrl | waived: the line only feeds a lint sink with no load, so no output can change |
| M30 | rtl/units/abt_filter.sv:628 | data | invert-rhs | `result_next.data = '0;` | `result_next.data = ~('0);` | unit:filter | killed by unit:filter:nearest_formats |
| M31 | rtl/units/abt_miss_route.sv:175 | control | invert-rhs | `assign client_last = last_q;` | `assign client_last = ~(last_q);` | unit:miss | killed by unit:miss:descriptor_client |
| M32 | rtl/units/abt_miss_route.sv:165 | control | invert-rhs | `assign fill_valid = write;` | `assign fill_valid = ~(write);` | unit:miss | killed by unit:miss:fills |
| M33 | rtl/units/abt_miss_ar.sv:226 | control | invert-rhs | `assign refetch_go = ar_load && refetch_want;` | `assign refetch_go = ~(ar_load && refetch_want);` | unit:miss | killed by unit:miss:fills |
| M34 | rtl/units/abt_data_pass.sv:181 | data | invert-rhs | `pass_emit.fault_va = bus_va_next;` | `pass_emit.fault_va = ~(bus_va_next);` | unit:cache | killed by unit:cache:same_line_twice |
| M35 | rtl/units/abt_cube_layer.sv:19 | data | invert-rhs | `assign mantissa = {1'b1, r[22:0]};` | `assign mantissa = ~({1'b1, r[22:0]});` | unit:lod | killed by unit:lod:test_lane_mask_and_status |
| M36 | rtl/units/abt_tag.sv:406 | control | invert-rhs | `err_next[CNT_META_ERROR] = EVENT_W'(meta_sent);` | `err_next[CNT_META_ERROR] = ~(EVENT_W'(meta_sent));` | unit:cache | killed by unit:cache:refcount_errors |
| M37 | rtl/units/abt_dsc_faults.sv:55 | control | invert-rhs | `border_fault_in = '0;` | `border_fault_in = ~('0);` | unit:dsc | killed by unit:dsc:border_faults |
| M38 | rtl/units/abt_dsc_meta.sv:312 | control | invert-rhs | `samp_valid_q <= '0;` | `samp_valid_q <= ~('0);` | unit:dsc | killed by unit:dsc:tag_parity |
| M39 | rtl/units/abt_decode.sv:181 | control | not-drop | `if (!record[PICKED].texel[texel].valid \|\| record[PICKED].texel[texel].border` | `if (record[PICKED].texel[texel].valid \|\| record[PICKED].texel[texel].border` | unit:filter | killed by unit:filter:nearest_formats |
| M40 | rtl/units/abt_decode_bc6h.sv:163 | control | eq-to-ne | `if (code == '0) begin` | `if (code != '0) begin` | unit:bptc | killed by unit:bptc:bc6h_every_mode |
| M41 | rtl/units/abt_decode_bc6h.sv:247 | data | invert-rhs | `b[0][9:0] = block[34:25];` | `b[0][9:0] = ~(block[34:25]);` | unit:bptc | killed by unit:bptc:bc6h_every_mode |
| M42 | rtl/units/abt_decode_bc6h.sv:296 | data | invert-rhs | `b[3][0]   = block[50];` | `b[3][0]   = ~(block[50]);` | unit:bptc | killed by unit:bptc:bc6h_every_mode |

## Notes on the results

Every RTL and checker file was run through verible-verilog-format after the
table was drawn. The formatter changed only spacing on the rows' lines and
wrapped none of them, so each row keeps its fault and its text, and its
location was moved to the formatted line number.

The FP32 adder and multiplier of the cube front moved unchanged into rtl/lib as
abt_fp32_add.sv and abt_fp32_mul.sv, so M18, M22 and M28 name those files now.
Their lines and faults are the same.

The data store was split into its head check, check stage and pass assembly,
so M24 and M34 name abt_data_pass.sv now, with the same lines and faults.

The lines of M03 and M12 are gone since the footprint FIFO and the cube front
stall on register copies, so M37 and M38 were drawn by the same script to bring
the rows that run back to 30.

M34 survived its first run, because the cache bench checked the fault address
of a pass only for translation faults. The bench now also expects the address
of the first bus-error line of a pass (zero when there is none), and
same_line_twice catches it.

M02 and M18 survived their first run. M02 is now caught by inv_busy_per_bit in
dv/unit/ctrl/test_guard.py, which sets one INVALIDATE bit at a time, and M18 by
test_cube_zero_derivatives in dv/unit/lod/test_guard.py, whose lanes give face
derivatives that cancel exactly or flush to zero. M06 survived its first run
and is caught by refetch_lost_before_pending, a miss bench case added for the
lost refetch word. M29 and M21 are waived because each changed line feeds only
a lint sink with no load, so both are equivalent by construction. M17, M20,
M26 and M30 had no verdict while the filter bench failed on the unchanged tree,
and were run again once it passed.

M39 to M42 were drawn on the BC7 and BC6H decode lines by draw.py with
`--files` naming abt_decode_bc7.sv, abt_decode_bc6h.sv, abt_decode_texel.sv
and abt_decode.sv, `--count 4` and the seed `bptc`. That gave two control and
two data rows, three in the BC6H decoder and one on the texel zeroing in the
output of decode. M39 runs on the filter bench and the other three on the
decoder bench. All four were killed on their first run, so no test was added
for them.
