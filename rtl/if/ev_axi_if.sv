// AXI4 master channels of the LSU
interface ev_axi_if;
  import ev_pkg::*;

  logic [  AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [           7:0] aw_len;
  logic [           2:0] aw_size;
  logic [           1:0] aw_burst;
  logic                  aw_valid;
  logic                  aw_ready;

  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;
  logic                  w_valid;
  logic                  w_ready;

  logic [  AXI_ID_W-1:0] b_id;
  logic [           1:0] b_resp;
  logic                  b_valid;
  logic                  b_ready;

  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [           7:0] ar_len;
  logic [           2:0] ar_size;
  logic [           1:0] ar_burst;
  logic                  ar_valid;
  logic                  ar_ready;

  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;
  logic                  r_valid;
  logic                  r_ready;

  modport rd(
      output ar_id,
      output ar_addr,
      output ar_len,
      output ar_size,
      output ar_burst,
      output ar_valid,
      input ar_ready,
      input r_id,
      input r_data,
      input r_resp,
      input r_last,
      input r_valid,
      output r_ready
  );
  modport wr(
      output aw_id,
      output aw_addr,
      output aw_len,
      output aw_size,
      output aw_burst,
      output aw_valid,
      input aw_ready,
      output w_data,
      output w_strb,
      output w_last,
      output w_valid,
      input w_ready,
      input b_id,
      input b_resp,
      input b_valid,
      output b_ready
  );
endinterface
