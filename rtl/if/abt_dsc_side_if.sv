// Descriptor cache side band: border colours to the filter and unpinning from it
interface abt_dsc_side_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // Border colour copy, written when a sampler entry fills
  logic                       border_valid;
  logic     [DSC_ENTRY_W-1:0] border_entry;
  logic     [           63:0] border_color;

  // Entry release once a quad's result leaves the filter
  logic                       unpin_valid;
  logic     [DSC_ENTRY_W-1:0] unpin_desc_entry;
  logic     [DSC_ENTRY_W-1:0] unpin_samp_entry;

  // Bad parity in the filter's border copy: refetch the sampler, and record the fault when asked
  logic                       border_error_valid;
  logic                       border_error_record;
  logic     [DSC_ENTRY_W-1:0] border_error_desc_entry;
  logic     [DSC_ENTRY_W-1:0] border_error_samp_entry;
  quad_id_t                   border_error_id;

  modport dsc(
      output border_valid,
      output border_entry,
      output border_color,
      input unpin_valid,
      input unpin_desc_entry,
      input unpin_samp_entry,
      input border_error_valid,
      input border_error_record,
      input border_error_desc_entry,
      input border_error_samp_entry,
      input border_error_id
  );
  modport filter(
      input border_valid,
      input border_entry,
      input border_color,
      output unpin_valid,
      output unpin_desc_entry,
      output unpin_samp_entry,
      output border_error_valid,
      output border_error_record,
      output border_error_desc_entry,
      output border_error_samp_entry,
      output border_error_id
  );
  modport monitor(
      input border_valid,
      input border_entry,
      input border_color,
      input unpin_valid,
      input unpin_desc_entry,
      input unpin_samp_entry,
      input border_error_valid,
      input border_error_record,
      input border_error_desc_entry,
      input border_error_samp_entry,
      input border_error_id
  );
endinterface
