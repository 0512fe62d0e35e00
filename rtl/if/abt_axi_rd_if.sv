// AXI4 read address and data channels between the fill engine and its clients
interface abt_axi_rd_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  logic                  ar_valid;
  logic                  ar_ready;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [           7:0] ar_len;

  logic                  r_valid;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  // Client fetches are single beats, so no client reads the last flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  r_last;
  /* verilator lint_on UNUSEDSIGNAL */

  modport client(
      output ar_valid,
      output ar_id,
      output ar_addr,
      output ar_len,
      input ar_ready,
      input r_valid,
      input r_id,
      input r_data,
      input r_resp,
      input r_last
  );
  modport engine(
      input ar_valid,
      input ar_id,
      input ar_addr,
      input ar_len,
      output ar_ready,
      output r_valid,
      output r_id,
      output r_data,
      output r_resp,
      output r_last
  );
  modport monitor(
      input ar_valid,
      input ar_id,
      input ar_addr,
      input ar_len,
      input ar_ready,
      input r_valid,
      input r_id,
      input r_data,
      input r_resp,
      input r_last
  );
endinterface
