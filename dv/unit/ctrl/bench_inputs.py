"""Every input of the control bench top but the clock and reset."""

INPUTS = (
    "assert_off", "req_valid", "req_warp_id", "req_beat", "req_op", "req_desc_index", "req_samp_index",
    "req_lane_mask", "req_coord_s", "req_coord_t", "req_coord_r", "req_lod", "req_grad", "quad_ready",
    "fe_fault_ready", "done_valid", "done_slot", "done_beat", "done_dropped", "hold_valid", "hold_slot",
    "hold_beat", "cmd_valid", "cmd", "cmd_slot", "fe_enable", "fe_texel_pending", "fe_desc_pending", "psel",
    "penable", "pwrite", "paddr", "pwdata", "fq_head_valid", "fq_head", "fq_count", "fq_overflow", "fq_park_valid",
    "fq_park_warp_slot", "fq_park_warp_id", "fq_park_beat", "fq_park_va", "regs_quiet", "regs_warps_idle",
    "regs_desc_busy", "tlb_inval_done", "texel_inval_done", "desc_inval_done", "err_event", "perf_event",
    "result_valid", "result_slot", "result_beat", "result_warp_id", "result_lane_mask", "result_status",
    "result_xlate_fault", "result_fault_va", "result_data", "res_credit", "mgr_idle", "rec_valid", "rec_data",
    "mgr_pop", "mgr_clear_overflow", "mgr_cmd_in_valid", "mgr_cmd_in", "mgr_cmd_in_park_slot",
)


def zero_inputs(dut):
    """Drives every input low, so that no unit of the bench sees a random value on a port it does not test."""
    for name in INPUTS:
        getattr(dut, name).value = 0
