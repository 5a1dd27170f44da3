interface ime_ctrl_if (
  input logic clk
);
  logic rst_n;
  logic test_en;  // i_test_en of the top under test
endinterface

interface ime_up_if (
  input logic clk,
  input logic rst_n
);
  import ime_pkg::*;

  up_id_t                 awid;
  addr_t                  awaddr;
  logic [AXI_LEN_W-1:0]   awlen;
  logic [AXI_SIZE_W-1:0]  awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic [UP_USER_W-1:0]   awuser;
  logic                   awvalid;
  logic                   awready;
  line_data_t             wdata;
  line_mask_t             wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  up_id_t                 bid;
  logic [AXI_RESP_W-1:0]  bresp;
  logic                   bvalid;
  logic                   bready;
  up_id_t                 arid;
  addr_t                  araddr;
  logic [AXI_LEN_W-1:0]   arlen;
  logic [AXI_SIZE_W-1:0]  arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic [UP_USER_W-1:0]   aruser;
  logic                   arvalid;
  logic                   arready;
  up_id_t                 rid;
  line_data_t             rdata;
  logic [AXI_RESP_W-1:0]  rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;
endinterface

interface ime_ds_if (
  input logic clk,
  input logic rst_n
);
  import ime_pkg::*;

  ds_id_t                 awid;
  addr_t                  awaddr;
  logic [AXI_LEN_W-1:0]   awlen;
  logic [AXI_SIZE_W-1:0]  awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic                   awvalid;
  logic                   awready;
  line_data_t             wdata;
  line_mask_t             wstrb;
  logic                   wlast;
  logic [MAC_W-1:0]       wuser;
  logic                   wvalid;
  logic                   wready;
  ds_id_t                 bid;
  logic [AXI_RESP_W-1:0]  bresp;
  logic                   bvalid;
  logic                   bready;
  ds_id_t                 arid;
  addr_t                  araddr;
  logic [AXI_LEN_W-1:0]   arlen;
  logic [AXI_SIZE_W-1:0]  arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic                   arvalid;
  logic                   arready;
  ds_id_t                 rid;
  line_data_t             rdata;
  logic [AXI_RESP_W-1:0]  rresp;
  logic                   rlast;
  logic [MAC_W-1:0]       ruser;
  logic                   rvalid;
  logic                   rready;
endinterface

interface ime_apb_if (
  input logic clk,
  input logic rst_n
);
  import ime_pkg::*;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
endinterface

interface ime_ent_if (
  input logic clk,
  input logic rst_n
);
  import ime_pkg::*;

  logic             valid;
  logic [ENT_W-1:0] data;
  logic             ready;
endinterface

// Re-key job lines, probed at the job unit's ports
interface ime_job_if (
  input logic clk,
  input logic rst_n
);
  import ime_pkg::*;

  logic      grant;
  rmw_tag_t  grant_tag;
  line_idx_t line;
  logic      done_valid;
  rmw_tag_t  done_tag;
  logic      fail_valid;
  rmw_tag_t  fail_tag;
endinterface
