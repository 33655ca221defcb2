module tb_cover
  import thb_pkg::*;
#(
    parameter type axi_req_t = thb_axi_req_t,
    parameter type axi_rsp_t = thb_axi_rsp_t
) (
    input logic         clk,
    input logic         rst_n,
    input axi_req_t     axi_req,
    input axi_rsp_t     axi_rsp,
    input thb_apb_req_t apb_req,
    input thb_apb_rsp_t apb_rsp,
    input thb_phy_req_t phy_req,
    input thb_phy_rsp_t phy_rsp,
    input logic         irq
);

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_ACT,
    KIND_PRE,
    KIND_REF
  } row_kind_e;

  typedef enum logic [1:0] {
    ACCESS_NONE,
    ACCESS_READ,
    ACCESS_WRITE
  } access_e;

  // channel state as seen on the pins
  typedef enum logic [2:0] {
    STATE_RESET,
    STATE_INIT,
    STATE_ACTIVE,
    STATE_POWER_DOWN,
    STATE_SELF_REFRESH
  } channel_state_e;

  typedef enum logic [1:0] {
    STROBE_NONE,
    STROBE_PARTIAL,
    STROBE_FULL
  } strobe_e;

  localparam logic [3:0] PAIR_PRE_ACT = {KIND_PRE, KIND_ACT};
  localparam logic [3:0] PAIR_PRE_PRE = {KIND_PRE, KIND_PRE};
  localparam logic [3:0] PAIR_PRE_REF = {KIND_PRE, KIND_REF};
  localparam logic [3:0] PAIR_REF_ACT = {KIND_REF, KIND_ACT};
  localparam logic [3:0] PAIR_REF_PRE = {KIND_REF, KIND_PRE};
  localparam logic [3:0] PAIR_REF_REF = {KIND_REF, KIND_REF};
  localparam logic [3:0] PAIR_READ_READ = {ACCESS_READ, ACCESS_READ};
  localparam logic [3:0] PAIR_READ_WRITE = {ACCESS_READ, ACCESS_WRITE};
  localparam logic [3:0] PAIR_WRITE_READ = {ACCESS_WRITE, ACCESS_READ};
  localparam logic [3:0] PAIR_WRITE_WRITE = {ACCESS_WRITE, ACCESS_WRITE};

  function automatic row_kind_e row_kind(thb_row_cmd_e cmd);
    case (cmd)
      ROW_ACT: return KIND_ACT;
      ROW_PRE, ROW_PREA: return KIND_PRE;
      ROW_REF, ROW_REFSB: return KIND_REF;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic access_e col_access(thb_col_cmd_e cmd);
    case (cmd)
      COL_RD, COL_RDA: return ACCESS_READ;
      COL_WR, COL_WRA: return ACCESS_WRITE;
      default: return ACCESS_NONE;
    endcase
  endfunction

  // per-slot sample values
  thb_row_cmd_e row_cmd;
  thb_col_cmd_e col_cmd;
  logic pc;
  logic slot;
  row_kind_e share_row;
  access_e share_col;
  logic [1:0] data_pattern;
  logic [1:0] parity_kind;

  // per-cycle sample values
  logic cycle_act;
  logic cycle_pre;
  logic cycle_col;
  logic cycle_ref;
  logic [3:0] row_pair;
  logic [3:0] col_pair;
  channel_state_e state;
  logic cattrip_seen;
  logic [TEMP_WIDTH-1:0] temp_seen;
  logic temp_known;
  logic irq_seen;
  strobe_e strobe;

  covergroup cg_row_command;
    cp_cmd: coverpoint row_cmd {
      bins act = {ROW_ACT};
      bins pre = {ROW_PRE};
      bins prea = {ROW_PREA};
      bins refsb = {ROW_REFSB};
      bins ref_all = {ROW_REF};
    }
    cp_pc: coverpoint pc {bins pc[] = {0, 1};}
    cp_slot: coverpoint slot {bins slot[] = {0, 1};}
    x_cmd_pc_slot: cross cp_cmd, cp_pc, cp_slot;
  endgroup

  covergroup cg_power_command;
    cp_cmd: coverpoint row_cmd {
      bins pde = {ROW_PDE}; bins pdx = {ROW_PDX}; bins sre = {ROW_SRE}; bins srx = {ROW_SRX};
    }
  endgroup

  covergroup cg_col_command;
    cp_cmd: coverpoint col_cmd {
      bins rd = {COL_RD}; bins rda = {COL_RDA}; bins wr = {COL_WR}; bins wra = {COL_WRA};
    }
    cp_pc: coverpoint pc {bins pc[] = {0, 1};}
    cp_slot: coverpoint slot {bins slot[] = {0, 1};}
    x_cmd_pc_slot: cross cp_cmd, cp_pc, cp_slot;
  endgroup

  covergroup cg_mrs;
    cp_cmd: coverpoint col_cmd {bins mrs = {COL_MRS};}
  endgroup

  // a row and a column command in the same slot
  covergroup cg_slot_share;
    cp_row: coverpoint share_row {
      bins act = {KIND_ACT}; bins pre = {KIND_PRE}; bins ref_any = {KIND_REF};
    }
    cp_col: coverpoint share_col {bins read = {ACCESS_READ}; bins write = {ACCESS_WRITE};}
    x_row_col: cross cp_row, cp_col;
  endgroup

  covergroup cg_cycle @(posedge clk iff (rst_n && phy_req.cke));
    cp_act: coverpoint cycle_act;
    cp_pre: coverpoint cycle_pre;
    cp_col: coverpoint cycle_col;
    x_act_pre_col: cross cp_act, cp_pre, cp_col;
    cp_ref_col: coverpoint {cycle_ref, cycle_col} {bins ref_with_col = {2'b11};}
    // slot 0 kind in the upper bits
    cp_row_pair: coverpoint row_pair {
      bins pre_act = {PAIR_PRE_ACT};
      bins pre_pre = {PAIR_PRE_PRE};
      bins pre_ref = {PAIR_PRE_REF};
      bins ref_act = {PAIR_REF_ACT};
      bins ref_pre = {PAIR_REF_PRE};
      bins ref_ref = {PAIR_REF_REF};
    }
    cp_col_pair: coverpoint col_pair {
      bins read_read = {PAIR_READ_READ};
      bins read_write = {PAIR_READ_WRITE};
      bins write_read = {PAIR_WRITE_READ};
      bins write_write = {PAIR_WRITE_WRITE};
    }
  endgroup

  // valid bits of slot 0 and slot 1 in the upper and lower bit
  covergroup cg_read_data;
    cp_pattern: coverpoint data_pattern {
      bins slot0 = {2'b10}; bins slot1 = {2'b01}; bins both = {2'b11};
    }
    cp_pc: coverpoint pc {bins pc[] = {0, 1};}
    x_pattern_pc: cross cp_pattern, cp_pc;
  endgroup

  covergroup cg_write_data;
    cp_pattern: coverpoint data_pattern {
      bins slot0 = {2'b10}; bins slot1 = {2'b01}; bins both = {2'b11};
    }
    cp_pc: coverpoint pc {bins pc[] = {0, 1};}
    x_pattern_pc: cross cp_pattern, cp_pc;
  endgroup

  covergroup cg_parity;
    cp_kind: coverpoint parity_kind {bins ca = {0}; bins wd = {1}; bins rd = {2};}
    cp_pc: coverpoint pc {bins pc[] = {0, 1};}
    x_kind_pc: cross cp_kind, cp_pc;
  endgroup

  covergroup cg_temp;
    cp_code: coverpoint temp_seen {bins code[] = {[0 : 7]};}
  endgroup

  covergroup cg_cattrip;
    cp_state: coverpoint state {
      bins init = {STATE_RESET, STATE_INIT};
      bins active = {STATE_ACTIVE};
      bins power_down = {STATE_POWER_DOWN};
      bins self_refresh = {STATE_SELF_REFRESH};
    }
  endgroup

  covergroup cg_ar @(posedge clk iff (rst_n && axi_req.ar_valid && axi_rsp.ar_ready));
    cp_burst: coverpoint axi_req.ar.burst {
      bins fixed = {2'b00}; bins incr = {2'b01}; bins wrap = {2'b10};
    }
    cp_size: coverpoint axi_req.ar.size {bins size[] = {[0 : 6]};}
    cp_len: coverpoint axi_req.ar.len {
      bins one = {0};
      bins two = {1};
      bins four = {3};
      bins eight = {7};
      bins sixteen = {15};
      bins short_other = {2, [4 : 6], [8 : 14]};
      bins long_mid = {[16 : 254]};
      bins longest = {255};
    }
    cp_lock: coverpoint axi_req.ar.lock {bins exclusive = {1};}
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  covergroup cg_aw @(posedge clk iff (rst_n && axi_req.aw_valid && axi_rsp.aw_ready));
    cp_burst: coverpoint axi_req.aw.burst {
      bins fixed = {2'b00}; bins incr = {2'b01}; bins wrap = {2'b10};
    }
    cp_size: coverpoint axi_req.aw.size {bins size[] = {[0 : 6]};}
    cp_len: coverpoint axi_req.aw.len {
      bins one = {0};
      bins two = {1};
      bins four = {3};
      bins eight = {7};
      bins sixteen = {15};
      bins short_other = {2, [4 : 6], [8 : 14]};
      bins long_mid = {[16 : 254]};
      bins longest = {255};
    }
    cp_lock: coverpoint axi_req.aw.lock {bins exclusive = {1};}
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  covergroup cg_w_strobe @(posedge clk iff (rst_n && axi_req.w_valid && axi_rsp.w_ready));
    cp_strobe: coverpoint strobe {
      bins none = {STROBE_NONE}; bins partial = {STROBE_PARTIAL}; bins full = {STROBE_FULL};
    }
  endgroup

  covergroup cg_b @(posedge clk iff (rst_n && axi_rsp.b_valid && axi_req.b_ready));
    cp_resp: coverpoint axi_rsp.b.resp {
      bins okay = {AXI_RESP_OKAY}; bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
  endgroup

  covergroup cg_r @(posedge clk iff (rst_n && axi_rsp.r_valid && axi_req.r_ready));
    cp_resp: coverpoint axi_rsp.r.resp {
      bins okay = {AXI_RESP_OKAY}; bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
  endgroup

  // valid held against a low ready
  covergroup cg_back_pressure @(posedge clk iff rst_n);
    cp_aw: coverpoint axi_req.aw_valid && !axi_rsp.aw_ready {bins stalled = {1};}
    cp_w: coverpoint axi_req.w_valid && !axi_rsp.w_ready {bins stalled = {1};}
    cp_ar: coverpoint axi_req.ar_valid && !axi_rsp.ar_ready {bins stalled = {1};}
    cp_b: coverpoint axi_rsp.b_valid && !axi_req.b_ready {bins stalled = {1};}
    cp_r: coverpoint axi_rsp.r_valid && !axi_req.r_ready {bins stalled = {1};}
  endgroup

  covergroup cg_apb @(posedge clk iff (rst_n && apb_req.psel && apb_req.penable && apb_rsp.pready));
    cp_write: coverpoint apb_req.pwrite {bins read = {0}; bins write = {1};}
    cp_error: coverpoint apb_rsp.pslverr {bins okay = {0}; bins error = {1};}
    x_write_error: cross cp_write, cp_error;
  endgroup

  covergroup cg_irq;
    cp_rise: coverpoint irq {bins raised = {1};}
  endgroup

  cg_row_command row_command_cover = new();
  cg_power_command power_command_cover = new();
  cg_col_command col_command_cover = new();
  cg_mrs mrs_cover = new();
  cg_slot_share slot_share_cover = new();
  cg_cycle cycle_cover = new();
  cg_read_data read_data_cover = new();
  cg_write_data write_data_cover = new();
  cg_parity parity_cover = new();
  cg_temp temp_cover = new();
  cg_cattrip cattrip_cover = new();
  cg_ar ar_cover = new();
  cg_aw aw_cover = new();
  cg_w_strobe w_strobe_cover = new();
  cg_b b_cover = new();
  cg_r r_cover = new();
  cg_back_pressure back_pressure_cover = new();
  cg_apb apb_cover = new();
  cg_irq irq_cover = new();

  // per-cycle summaries for cg_cycle
  always_comb begin
    cycle_act = 1'b0;
    cycle_pre = 1'b0;
    cycle_ref = 1'b0;
    cycle_col = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cycle_act |= row_kind(phy_req.row[s].cmd) == KIND_ACT;
      cycle_pre |= row_kind(phy_req.row[s].cmd) == KIND_PRE;
      cycle_ref |= row_kind(phy_req.row[s].cmd) == KIND_REF;
      cycle_col |= col_access(phy_req.col[s].cmd) != ACCESS_NONE;
    end
    row_pair = {row_kind(phy_req.row[0].cmd), row_kind(phy_req.row[1].cmd)};
    col_pair = {col_access(phy_req.col[0].cmd), col_access(phy_req.col[1].cmd)};
    if (axi_req.w.strb == '0) strobe = STROBE_NONE;
    else if (&axi_req.w.strb) strobe = STROBE_FULL;
    else strobe = STROBE_PARTIAL;
  end

  // channel state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_RESET;
    end else if (!phy_req.dram_rst_n) begin
      state <= STATE_RESET;
    end else begin
      if (state == STATE_RESET) state <= STATE_INIT;
      if (state == STATE_INIT && phy_req.cke) state <= STATE_ACTIVE;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        case (phy_req.row[s].cmd)
          ROW_PDE: state <= STATE_POWER_DOWN;
          ROW_SRE: state <= STATE_SELF_REFRESH;
          ROW_PDX, ROW_SRX: state <= STATE_ACTIVE;
          default: ;
        endcase
      end
    end
  end

  // slot and pseudo-channel events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot = s[0];
        row_cmd = phy_req.row[s].cmd;
        col_cmd = phy_req.col[s].cmd;
        pc = phy_req.row[s].pc;
        if (row_kind(row_cmd) != KIND_NONE) row_command_cover.sample();
        if (row_cmd inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}) power_command_cover.sample();
        pc = phy_req.col[s].pc;
        if (col_access(col_cmd) != ACCESS_NONE) col_command_cover.sample();
        if (col_cmd == COL_MRS) mrs_cover.sample();
        share_row = row_kind(row_cmd);
        share_col = col_access(col_cmd);
        if (share_row != KIND_NONE && share_col != ACCESS_NONE) slot_share_cover.sample();
      end

      for (int p = 0; p < NUM_PC; p++) begin
        pc = p[0];
        data_pattern = {phy_rsp.rdata[p][0].valid, phy_rsp.rdata[p][1].valid};
        if (data_pattern != 2'b00) read_data_cover.sample();
        data_pattern = {phy_req.wdata[p][0].valid, phy_req.wdata[p][1].valid};
        if (data_pattern != 2'b00) write_data_cover.sample();
        parity_kind = 2'd0;
        if (phy_rsp.par_ca[p]) parity_cover.sample();
        parity_kind = 2'd1;
        if (phy_rsp.par_wd[p]) parity_cover.sample();
        parity_kind = 2'd2;
        if (phy_rsp.par_rd[p]) parity_cover.sample();
      end
    end
  end

  // input changes and edges
  always @(posedge clk) begin
    if (rst_n) begin
      if (!temp_known || phy_rsp.temp != temp_seen) begin
        temp_seen = phy_rsp.temp;
        temp_cover.sample();
      end
      if (phy_rsp.cattrip && !cattrip_seen) cattrip_cover.sample();
      if (irq && !irq_seen) irq_cover.sample();
    end
    temp_known = rst_n;
    cattrip_seen = rst_n && phy_rsp.cattrip;
    irq_seen = rst_n && irq;
  end

endmodule
