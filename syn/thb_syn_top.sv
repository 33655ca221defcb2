module thb_syn_top
  import thb_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned ROW_WIDTH = 14,
    parameter int unsigned AXI_ID_WIDTH = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  thb_apb_req_t apb_req,
    output thb_apb_rsp_t apb_rsp,
    output thb_phy_req_t phy_req,
    input  thb_phy_rsp_t phy_rsp,
    output logic         irq,

    // AXI4 with the configured ID width
    input  logic [  AXI_ID_WIDTH-1:0] aw_id,
    input  logic [AXI_ADDR_WIDTH-1:0] aw_addr,
    input  logic [               7:0] aw_len,
    input  logic [               2:0] aw_size,
    input  logic [               1:0] aw_burst,
    input  logic                      aw_lock,
    input  logic [               3:0] aw_cache,
    input  logic [               2:0] aw_prot,
    input  logic [               3:0] aw_qos,
    input  logic                      aw_valid,
    output logic                      aw_ready,
    input  logic [AXI_DATA_WIDTH-1:0] w_data,
    input  logic [AXI_STRB_WIDTH-1:0] w_strb,
    input  logic                      w_last,
    input  logic                      w_valid,
    output logic                      w_ready,
    output logic [  AXI_ID_WIDTH-1:0] b_id,
    output logic [               1:0] b_resp,
    output logic                      b_valid,
    input  logic                      b_ready,
    input  logic [  AXI_ID_WIDTH-1:0] ar_id,
    input  logic [AXI_ADDR_WIDTH-1:0] ar_addr,
    input  logic [               7:0] ar_len,
    input  logic [               2:0] ar_size,
    input  logic [               1:0] ar_burst,
    input  logic                      ar_lock,
    input  logic [               3:0] ar_cache,
    input  logic [               2:0] ar_prot,
    input  logic [               3:0] ar_qos,
    input  logic                      ar_valid,
    output logic                      ar_ready,
    output logic [  AXI_ID_WIDTH-1:0] r_id,
    output logic [AXI_DATA_WIDTH-1:0] r_data,
    output logic [               1:0] r_resp,
    output logic                      r_last,
    output logic                      r_valid,
    input  logic                      r_ready
);

  localparam thb_cfg_t CFG = '{
      NUM_BANKS: NUM_BANKS,
      QUEUE_DEPTH: QUEUE_DEPTH,
      ROW_WIDTH: ROW_WIDTH,
      AXI_ID_WIDTH: AXI_ID_WIDTH
  };

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
  } ax_t;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0] id;
    logic [1:0]              resp;
  } b_t;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [1:0]                resp;
    logic                      last;
  } r_t;

  typedef struct packed {
    ax_t        aw;
    logic       aw_valid;
    thb_axi_w_t w;
    logic       w_valid;
    logic       b_ready;
    ax_t        ar;
    logic       ar_valid;
    logic       r_ready;
  } req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    b_t   b;
    logic ar_ready;
    logic r_valid;
    r_t   r;
  } rsp_t;

  req_t axi_req;
  rsp_t axi_rsp;

  assign axi_req.aw = '{
          id: aw_id,
          addr: aw_addr,
          len: aw_len,
          size: aw_size,
          burst: aw_burst,
          lock: aw_lock,
          cache: aw_cache,
          prot: aw_prot,
          qos: aw_qos
      };
  assign axi_req.aw_valid = aw_valid;
  assign axi_req.w = '{data: w_data, strb: w_strb, last: w_last};
  assign axi_req.w_valid = w_valid;
  assign axi_req.b_ready = b_ready;
  assign axi_req.ar = '{
          id: ar_id,
          addr: ar_addr,
          len: ar_len,
          size: ar_size,
          burst: ar_burst,
          lock: ar_lock,
          cache: ar_cache,
          prot: ar_prot,
          qos: ar_qos
      };
  assign axi_req.ar_valid = ar_valid;
  assign axi_req.r_ready = r_ready;

  assign aw_ready = axi_rsp.aw_ready;
  assign w_ready = axi_rsp.w_ready;
  assign b_id = axi_rsp.b.id;
  assign b_resp = axi_rsp.b.resp;
  assign b_valid = axi_rsp.b_valid;
  assign ar_ready = axi_rsp.ar_ready;
  assign r_id = axi_rsp.r.id;
  assign r_data = axi_rsp.r.data;
  assign r_resp = axi_rsp.r.resp;
  assign r_last = axi_rsp.r.last;
  assign r_valid = axi_rsp.r_valid;

  thb_top #(
      .CFG      (CFG),
      .axi_req_t(req_t),
      .axi_rsp_t(rsp_t)
  ) u_top (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp),
      .irq    (irq)
  );

endmodule
