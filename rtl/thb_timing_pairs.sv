module thb_timing_pairs
  import thb_pkg::*;
(
    input  thb_row_cand_t [NUM_ROW_CAND-1:0]                   row_cand,
    input  thb_col_cand_t [NUM_COL_CAND-1:0]                   col_cand,
    output logic          [    NUM_CAND-1:0][    NUM_CAND-1:0] pair_cross,
    output logic          [NUM_ROW_CAND-1:0][NUM_COL_CAND-1:0] pair_same
);

  // command classes for the pair tables
  logic [NUM_CAND-1:0]                     cand_live;
  logic [NUM_CAND-1:0]                     cand_row;
  logic [NUM_CAND-1:0]                     cand_pc;
  logic [NUM_CAND-1:0][MAX_BANK_WIDTH-1:0] cand_bank;
  logic [NUM_CAND-1:0]                     cand_act;
  logic [NUM_CAND-1:0]                     cand_pre;
  logic [NUM_CAND-1:0]                     cand_prea;
  logic [NUM_CAND-1:0]                     cand_refsb;
  logic [NUM_CAND-1:0]                     cand_ref;
  logic [NUM_CAND-1:0]                     cand_entry;
  logic [NUM_CAND-1:0]                     cand_sre;
  logic [NUM_CAND-1:0]                     cand_channel;
  logic [NUM_CAND-1:0]                     cand_mrs;
  logic [NUM_CAND-1:0]                     cand_access;
  logic [NUM_CAND-1:0]                     cand_plain_access;

  always_comb begin
    for (int i = 0; i < NUM_ROW_CAND; i++) begin
      thb_row_cmd_e cmd;
      cmd = row_cand[i].cmd;
      cand_live[i] = row_cand[i].valid && (cmd != ROW_NOP);
      cand_row[i] = 1'b1;
      cand_pc[i] = row_cand[i].pc;
      cand_bank[i] = row_cand[i].bank;
      cand_act[i] = cmd == ROW_ACT;
      cand_pre[i] = cmd == ROW_PRE;
      cand_prea[i] = cmd == ROW_PREA;
      cand_refsb[i] = cmd == ROW_REFSB;
      cand_ref[i] = cmd == ROW_REF;
      cand_entry[i] = (cmd == ROW_PDE) || (cmd == ROW_SRE);
      cand_sre[i] = cmd == ROW_SRE;
      cand_channel[i]      = (cmd == ROW_PDE) || (cmd == ROW_PDX) || (cmd == ROW_SRE)
                           || (cmd == ROW_SRX);
      cand_mrs[i] = 1'b0;
      cand_access[i] = 1'b0;
      cand_plain_access[i] = 1'b0;
    end
    for (int j = 0; j < NUM_COL_CAND; j++) begin
      thb_col_cmd_e cmd;
      int unsigned  k;
      cmd                  = col_cand[j].cmd;
      k                    = NUM_ROW_CAND + j;
      cand_live[k]         = col_cand[j].valid && (cmd != COL_NOP);
      cand_row[k]          = 1'b0;
      cand_pc[k]           = col_cand[j].pc;
      cand_bank[k]         = col_cand[j].bank;
      cand_act[k]          = 1'b0;
      cand_pre[k]          = 1'b0;
      cand_prea[k]         = 1'b0;
      cand_refsb[k]        = 1'b0;
      cand_ref[k]          = 1'b0;
      cand_entry[k]        = 1'b0;
      cand_sre[k]          = 1'b0;
      cand_mrs[k]          = cmd == COL_MRS;
      cand_channel[k]      = cand_mrs[k];
      cand_plain_access[k] = (cmd == COL_RD) || (cmd == COL_WR);
      cand_access[k]       = cand_plain_access[k] || (cmd == COL_RDA) || (cmd == COL_WRA);
    end
  end

  // slot 0 against slot 1
  // The table is exact for the pairs in which both commands are legal alone. A PRE or PREA never
  // forbids a later ACT, REFSB, REF, MRS or SRE, because any bank that such a command needs is
  // already closed, where the precharge has no effect.
  always_comb begin
    for (int a = 0; a < NUM_CAND; a++) begin
      for (int b = 0; b < NUM_CAND; b++) begin
        logic same_pc;
        logic same_bank;
        logic forbids;
        same_pc = cand_pc[a] == cand_pc[b];
        same_bank = same_pc && (cand_bank[a] == cand_bank[b]);
        forbids   = cand_channel[a]
                  || (cand_act[a] && (cand_row[b] || cand_mrs[b] || (cand_access[b] && same_bank)))
                  || (((cand_pre[a] && same_bank) || (cand_prea[a] && same_pc)) && cand_access[b])
                  || (cand_refsb[a] && (cand_sre[b] || (same_pc && (cand_act[b] || cand_refsb[b]
                      || cand_ref[b])) || (same_bank && cand_access[b])))
                  || (cand_ref[a] && (cand_sre[b] || (same_pc && !cand_channel[b])))
                  || (cand_access[a] && (cand_entry[b] || cand_mrs[b]
                      || (same_pc && (cand_access[b] || cand_ref[b]))
                      || (same_bank && (cand_act[b] || cand_refsb[b]))
                      || (cand_plain_access[a] && ((same_bank && cand_pre[b])
                          || (same_pc && cand_prea[b])))));
        pair_cross[a][b] = cand_live[a] && cand_live[b] && forbids;
      end
    end
  end

  // row and column command in one slot
  always_comb begin
    for (int i = 0; i < NUM_ROW_CAND; i++) begin
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        int unsigned k;
        logic        same_pc;
        logic        same_bank;
        k = NUM_ROW_CAND + j;
        same_pc = cand_pc[i] == cand_pc[k];
        same_bank = same_pc && (cand_bank[i] == cand_bank[k]);
        pair_same[i][j] = cand_live[i] && cand_live[k]
                        && (cand_channel[i] || cand_channel[k]
                            || (cand_access[k] && ((same_pc && (cand_prea[i] || cand_ref[i]))
                                || (same_bank && (cand_act[i] || cand_pre[i] || cand_refsb[i])))));
      end
    end
  end

endmodule
