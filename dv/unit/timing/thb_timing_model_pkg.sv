package thb_timing_model_pkg;
  import thb_pkg::*;

  class timing_model #(
      parameter int unsigned NUM_BANKS = 16
  );
    localparam longint NEVER = -64'sd1_000_000;
    localparam int unsigned WINDOW = 4;
    localparam longint SETTLE_SLOTS = 4;

    longint rl, wl, trcd, trp, tras, trc, trrd, tfaw, tccd, twtr, trtw, twr, trtp;
    longint trrefd, txp, tcke, tmrd, trfc, trfcsb, txs;

    // bank state and the slot of the last command of each kind
    bit is_open[NUM_PC][NUM_BANKS];
    int open_row[NUM_PC][NUM_BANKS];
    longint act_at[NUM_PC][NUM_BANKS];
    longint pre_at[NUM_PC][NUM_BANKS];
    longint rd_at[NUM_PC][NUM_BANKS];
    longint wr_at[NUM_PC][NUM_BANKS];
    longint refsb_at[NUM_PC][NUM_BANKS];
    longint act_window[NUM_PC][WINDOW];
    longint ref_at[NUM_PC];
    longint col_at[NUM_PC];
    longint rd_pc_at[NUM_PC];
    longint wr_pc_at[NUM_PC];
    longint row_act_at;
    longint rd_any_at;
    longint wr_any_at;
    longint pde_at;
    longint pdx_at;
    longint sre_at;
    longint srx_at;
    longint mrs_at;
    longint settle_at;
    thb_power_e power;

    function void load(input thb_timing_t t);
      rl = longint'(t.rl);
      wl = longint'(t.wl);
      trcd = longint'(t.trcd);
      trp = longint'(t.trp);
      tras = longint'(t.tras);
      trc = longint'(t.trc);
      trrd = longint'(t.trrd);
      tfaw = longint'(t.tfaw);
      tccd = longint'(t.tccd);
      twtr = longint'(t.twtr);
      trtw = longint'(t.trtw);
      twr = longint'(t.twr);
      trtp = longint'(t.trtp);
      trrefd = longint'(t.trrefd);
      txp = longint'(t.txp);
      tcke = longint'(t.tcke);
      tmrd = longint'(t.tmrd);
      trfc = longint'(t.trfc);
      trfcsb = longint'(t.trfcsb);
      txs = longint'(t.txs);
    endfunction

    function void clear();
      for (int p = 0; p < NUM_PC; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          is_open[p][b] = 1'b0;
          open_row[p][b] = 0;
          act_at[p][b] = NEVER;
          pre_at[p][b] = NEVER;
          rd_at[p][b] = NEVER;
          wr_at[p][b] = NEVER;
          refsb_at[p][b] = NEVER;
        end
        for (int w = 0; w < WINDOW; w++) act_window[p][w] = NEVER;
        ref_at[p]   = NEVER;
        col_at[p]   = NEVER;
        rd_pc_at[p] = NEVER;
        wr_pc_at[p] = NEVER;
      end
      row_act_at = NEVER;
      rd_any_at = NEVER;
      wr_any_at = NEVER;
      pde_at = NEVER;
      pdx_at = NEVER;
      sre_at = NEVER;
      srx_at = NEVER;
      mrs_at = NEVER;
      settle_at = SETTLE_SLOTS;
      power = PWR_ACTIVE;
    endfunction

    function void copy(input timing_model#(NUM_BANKS) other);
      rl = other.rl;
      wl = other.wl;
      trcd = other.trcd;
      trp = other.trp;
      tras = other.tras;
      trc = other.trc;
      trrd = other.trrd;
      tfaw = other.tfaw;
      tccd = other.tccd;
      twtr = other.twtr;
      trtw = other.trtw;
      twr = other.twr;
      trtp = other.trtp;
      trrefd = other.trrefd;
      txp = other.txp;
      tcke = other.tcke;
      tmrd = other.tmrd;
      trfc = other.trfc;
      trfcsb = other.trfcsb;
      txs = other.txs;
      is_open = other.is_open;
      open_row = other.open_row;
      act_at = other.act_at;
      pre_at = other.pre_at;
      rd_at = other.rd_at;
      wr_at = other.wr_at;
      refsb_at = other.refsb_at;
      act_window = other.act_window;
      ref_at = other.ref_at;
      col_at = other.col_at;
      rd_pc_at = other.rd_pc_at;
      wr_pc_at = other.wr_pc_at;
      row_act_at = other.row_act_at;
      rd_any_at = other.rd_any_at;
      wr_any_at = other.wr_any_at;
      pde_at = other.pde_at;
      pdx_at = other.pdx_at;
      sre_at = other.sre_at;
      srx_at = other.srx_at;
      mrs_at = other.mrs_at;
      settle_at = other.settle_at;
      power = other.power;
    endfunction

    // rules for every command, including the two cycles after reset in which the engine refuses all
    function bit channel_ok(input longint t);
      return t >= settle_at && t >= mrs_at + tmrd && t >= pdx_at + txp && t >= srx_at + txs;
    endfunction

    // REF blocks every command that names its pseudo-channel
    function bit pc_ok(input int p, input longint t);
      return t >= ref_at[p] + trfc;
    endfunction

    function bit pre_ok(input int p, input int b, input longint t);
      return t >= act_at[p][b] + tras && t >= rd_at[p][b] + trtp && t >= wr_at[p][b] + wl + 2 + twr;
    endfunction

    function bit precharged(input int p, input int b, input longint t);
      return !is_open[p][b] && t >= pre_at[p][b] + trp && t >= refsb_at[p][b] + trfcsb;
    endfunction

    function bit bursts_done(input longint t);
      return t >= rd_any_at + rl + 2 && t >= wr_any_at + wl + 2 + twr;
    endfunction

    function longint bank_act_ready(input int p, input int b);
      longint ready;
      ready = act_at[p][b] + trc;
      if (pre_at[p][b] + trp > ready) ready = pre_at[p][b] + trp;
      if (refsb_at[p][b] + trfcsb > ready) ready = refsb_at[p][b] + trfcsb;
      if (ref_at[p] + trfc > ready) ready = ref_at[p] + trfc;
      return ready;
    endfunction

    function bit row_legal(input thb_row_cmd_e cmd, input int p, input int b, input longint t);
      if (t < row_act_at + 2 || !channel_ok(t)) return 1'b0;
      if (cmd == ROW_PDX) return power == PWR_POWER_DOWN && t >= pde_at + tcke;
      if (cmd == ROW_SRX) return power == PWR_SELF_REF && t >= sre_at + tcke;
      if (power != PWR_ACTIVE) return 1'b0;
      case (cmd)
        ROW_ACT: begin
          if (is_open[p][b] || !pc_ok(p, t)) return 1'b0;
          if (t < act_at[p][b] + trc || t < pre_at[p][b] + trp || t < refsb_at[p][b] + trfcsb)
            return 1'b0;
          if (t < act_window[p][WINDOW-1] + tfaw) return 1'b0;
          for (int o = 0; o < NUM_BANKS; o++) begin
            if (o != b && (t < act_at[p][o] + trrd || t < refsb_at[p][o] + trrefd)) return 1'b0;
          end
          return 1'b1;
        end
        ROW_PRE: return pc_ok(p, t) && pre_ok(p, b, t);
        ROW_PREA: begin
          if (!pc_ok(p, t)) return 1'b0;
          for (int o = 0; o < NUM_BANKS; o++) if (!pre_ok(p, o, t)) return 1'b0;
          return 1'b1;
        end
        ROW_REFSB: begin
          if (!pc_ok(p, t) || !precharged(p, b, t)) return 1'b0;
          for (int o = 0; o < NUM_BANKS; o++) begin
            if (o != b && (t < act_at[p][o] + trrefd || t < refsb_at[p][o] + trrefd)) return 1'b0;
          end
          return 1'b1;
        end
        ROW_REF: begin
          if (!pc_ok(p, t)) return 1'b0;
          for (int o = 0; o < NUM_BANKS; o++) if (!precharged(p, o, t)) return 1'b0;
          return 1'b1;
        end
        ROW_PDE: return bursts_done(t);
        ROW_SRE: begin
          if (!bursts_done(t)) return 1'b0;
          for (int q = 0; q < NUM_PC; q++) begin
            if (!pc_ok(q, t)) return 1'b0;
            for (int o = 0; o < NUM_BANKS; o++) if (!precharged(q, o, t)) return 1'b0;
          end
          return 1'b1;
        end
        default: return 1'b0;
      endcase
    endfunction

    function bit col_legal(input thb_col_cmd_e cmd, input int p, input int b, input longint t);
      if (!channel_ok(t) || power != PWR_ACTIVE) return 1'b0;
      if (cmd == COL_MRS) begin
        for (int q = 0; q < NUM_PC; q++) begin
          for (int o = 0; o < NUM_BANKS; o++)
          if (is_open[q][o] || t < pre_at[q][o] + trp) return 1'b0;
        end
        return 1'b1;
      end
      if (!pc_ok(p, t) || !is_open[p][b] || t < act_at[p][b] + trcd || t < col_at[p] + tccd)
        return 1'b0;
      case (cmd)
        COL_RD, COL_RDA: return t >= wr_pc_at[p] + wl + 2 + twtr;
        COL_WR, COL_WRA: return t >= rd_pc_at[p] + trtw;
        default: return 1'b0;
      endcase
    endfunction

    function void apply_row(input thb_row_cmd_e cmd, input int p, input int b, input int row,
                            input longint t);
      case (cmd)
        ROW_ACT: begin
          is_open[p][b]  = 1'b1;
          open_row[p][b] = row;
          act_at[p][b]   = t;
          for (int w = WINDOW - 1; w > 0; w--) act_window[p][w] = act_window[p][w-1];
          act_window[p][0] = t;
          row_act_at = t;
        end
        ROW_PRE: begin
          if (is_open[p][b]) begin
            is_open[p][b] = 1'b0;
            pre_at[p][b]  = t;
          end
        end
        ROW_PREA: begin
          for (int o = 0; o < NUM_BANKS; o++) begin
            if (is_open[p][o]) begin
              is_open[p][o] = 1'b0;
              pre_at[p][o]  = t;
            end
          end
        end
        ROW_REFSB: refsb_at[p][b] = t;
        ROW_REF:   ref_at[p] = t;
        ROW_PDE: begin
          power  = PWR_POWER_DOWN;
          pde_at = t;
        end
        ROW_PDX: begin
          power  = PWR_ACTIVE;
          pdx_at = t;
        end
        ROW_SRE: begin
          power  = PWR_SELF_REF;
          sre_at = t;
        end
        ROW_SRX: begin
          power  = PWR_ACTIVE;
          srx_at = t;
        end
        default:   ;
      endcase
    endfunction

    // implied precharge of RDA and WRA. A RD or WR of an earlier activation is older than that
    // activation's own PRE, so the last RD and WR of the bank can stand in for those since the ACT.
    function longint latest(input longint a, input longint b, input longint c);
      longint value = a > b ? a : b;
      return value > c ? value : c;
    endfunction

    function void apply_col(input thb_col_cmd_e cmd, input int p, input int b, input longint t);
      case (cmd)
        COL_RD, COL_RDA: begin
          col_at[p]   = t;
          rd_pc_at[p] = t;
          rd_any_at   = t;
          if (cmd == COL_RD) begin
            rd_at[p][b] = t;
          end else begin
            is_open[p][b] = 1'b0;
            pre_at[p][b]  = latest(act_at[p][b] + tras, t + trtp, wr_at[p][b] + wl + 2 + twr);
          end
        end
        COL_WR, COL_WRA: begin
          col_at[p]   = t;
          wr_pc_at[p] = t;
          wr_any_at   = t;
          if (cmd == COL_WR) begin
            wr_at[p][b] = t;
          end else begin
            is_open[p][b] = 1'b0;
            pre_at[p][b]  = latest(act_at[p][b] + tras, rd_at[p][b] + trtp, t + wl + 2 + twr);
          end
        end
        COL_MRS: mrs_at = t;
        default: ;
      endcase
    endfunction

    // a row and a column command in one slot, both legal alone
    function bit share_ok(input thb_row_cmd_e row_cmd, input int row_pc, input int row_bank,
                          input thb_col_cmd_e col_cmd, input int col_pc, input int col_bank);
      if (col_cmd == COL_MRS) return 1'b0;
      case (row_cmd)
        ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX: return 1'b0;
        ROW_ACT, ROW_PRE, ROW_REFSB: return !(row_pc == col_pc && row_bank == col_bank);
        ROW_PREA, ROW_REF: return row_pc != col_pc;
        default: return 1'b1;
      endcase
    endfunction

    // limits of the bank, its refresh and the power state, up to the last slot of the cycle after next
    function longint soon_ready(input int p, input int b);
      longint ready = bank_act_ready(p, b);
      if (pdx_at + txp > ready) ready = pdx_at + txp;
      if (srx_at + txs > ready) ready = srx_at + txs;
      return ready;
    endfunction

    // the limits behind soon_ready, in slots from t
    function string soon_reasons(input int p, input int b, input longint t);
      return $sformatf(
          "act+tRC %0d, pre+tRP %0d, refsb+tRFCSB %0d, ref+tRFC %0d, pdx+tXP %0d, srx+tXS %0d",
          act_at[p][b] + trc - t,
          pre_at[p][b] + trp - t,
          refsb_at[p][b] + trfcsb - t,
          ref_at[p] + trfc - t,
          pdx_at + txp - t,
          srx_at + txs - t
      );
    endfunction

    function bit act_soon(input int p, input int b, input longint cycle);
      return !is_open[p][b] && power == PWR_ACTIVE && soon_ready(p, b) <= 2 * cycle + 5;
    endfunction

  endclass

endpackage
