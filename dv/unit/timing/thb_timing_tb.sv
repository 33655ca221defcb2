module thb_timing_tb #(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_WIDTH = 14
);
  import thb_pkg::*;
  import thb_timing_model_pkg::*;

  localparam thb_cfg_t CFG = '{
      NUM_BANKS: NUM_BANKS,
      QUEUE_DEPTH: THB_CFG_DEFAULT.QUEUE_DEPTH,
      ROW_WIDTH: ROW_WIDTH,
      AXI_ID_WIDTH: THB_CFG_DEFAULT.AXI_ID_WIDTH
  };
  localparam int unsigned CYCLE = 10;
  localparam int unsigned ROW_CMDS = 10;
  localparam int unsigned COL_CMDS = 6;
  localparam int unsigned MAX_WAIT = 3000;
  localparam int unsigned REPORT_LIMIT = 10;

  typedef timing_model#(NUM_BANKS) model_t;

  // error classes, each with its own report limit
  typedef enum int {
    ERR_LEGAL,
    ERR_CROSS,
    ERR_SAME,
    ERR_STATE,
    ERR_SOON,
    ERR_DIRECTED,
    ERR_CLASSES
  } err_class_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  thb_rcfg_t rcfg;

  thb_row_cand_t [NUM_ROW_CAND-1:0] row_cand;
  thb_col_cand_t [NUM_COL_CAND-1:0] col_cand;
  logic [NUM_ROW_CAND-1:0][NUM_SLOTS-1:0] row_ok;
  logic [NUM_COL_CAND-1:0][NUM_SLOTS-1:0] col_ok;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] pair_cross;
  logic [NUM_ROW_CAND-1:0][NUM_COL_CAND-1:0] pair_same;
  thb_row_slot_t [NUM_SLOTS-1:0] issue_row;
  thb_col_slot_t [NUM_SLOTS-1:0] issue_col;
  logic [NUM_PC-1:0][NUM_BANKS-1:0] bank_open;
  logic [NUM_PC-1:0][NUM_BANKS-1:0][ROW_WIDTH-1:0] bank_row;
  logic [NUM_PC-1:0][NUM_BANKS-1:0] act_soon;

  thb_timing #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rcfg      (rcfg),
      .row_cand  (row_cand),
      .col_cand  (col_cand),
      .row_ok    (row_ok),
      .col_ok    (col_ok),
      .pair_cross(pair_cross),
      .pair_same (pair_same),
      .issue_row (issue_row),
      .issue_col (issue_col),
      .bank_open (bank_open),
      .bank_row  (bank_row),
      .act_soon  (act_soon)
  );

  always #(CYCLE / 2) clk = ~clk;

  model_t model = new();
  model_t scratch = new();
  longint cycle = 0;
  string phase = "reset";

  int errors[ERR_CLASSES];
  int legal_checks = 0;
  int pair_checks = 0;
  int state_checks = 0;
  int directed_checks = 0;
  int row_issued_count[ROW_CMDS];
  int col_issued_count[COL_CMDS];
  int odd_first[ROW_CMDS + COL_CMDS];
  int cross_seen[ROW_CMDS + COL_CMDS][ROW_CMDS + COL_CMDS][2];
  int same_seen[ROW_CMDS][COL_CMDS][2];

  // verdicts of the current cycle
  bit model_ok[NUM_CAND][NUM_SLOTS];
  bit both_ok[NUM_CAND][NUM_SLOTS];
  bit model_cross[NUM_CAND][NUM_CAND];
  logic seen_ok[NUM_CAND][NUM_SLOTS];
  int pick_row[NUM_SLOTS];
  int pick_col[NUM_SLOTS];
  bit issued[NUM_CAND];

  // directed placement, -1 for none
  bit directed = 1'b0;
  int want_row[NUM_SLOTS];
  int want_col[NUM_SLOTS];

  bit trace = 1'b0;

  // random stream state
  bit quiet = 1'b0;
  int issue_percent = 80;

  // mismatches grouped by kind of command and direction, for the summary
  int signature_count[string];

  function automatic void fail(input err_class_e kind, input string what,
                               input string signature = "");
    errors[kind]++;
    if (signature != "") begin
      if (!signature_count.exists(signature)) begin
        signature_count[signature] = 0;
        $error("cycle %0d (%s): %s", cycle, phase, what);
      end
      signature_count[signature]++;
    end
    if (errors[kind] <= REPORT_LIMIT) $error("cycle %0d (%s): %s", cycle, phase, what);
  endfunction

  // a permissive engine allows what a rule forbids, a conservative one refuses a legal command
  function automatic string direction(input logic seen);
    if ($isunknown(seen)) return "unknown";
    return seen ? "permissive" : "conservative";
  endfunction

  function automatic string relation(input int a, input int b);
    if (cand_pc(a) != cand_pc(b)) return "other pc";
    if (cand_bank(a) != cand_bank(b)) return "same pc";
    return "same bank";
  endfunction

  function automatic string kind_name(input int i);
    if (is_row(i)) return row_cand[i].cmd.name();
    return col_cand[i-NUM_ROW_CAND].cmd.name();
  endfunction

  function automatic int total_errors();
    int sum = 0;
    for (int k = 0; k < ERR_CLASSES; k++) sum += errors[k];
    return sum;
  endfunction

  function automatic longint later(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  // candidate access by index, rows first
  function automatic bit is_row(input int i);
    return i < NUM_ROW_CAND;
  endfunction

  function automatic bit cand_valid(input int i);
    return is_row(i) ? row_cand[i].valid : col_cand[i-NUM_ROW_CAND].valid;
  endfunction

  function automatic int cand_pc(input int i);
    return is_row(i) ? int'(row_cand[i].pc) : int'(col_cand[i-NUM_ROW_CAND].pc);
  endfunction

  function automatic int cand_bank(input int i);
    return is_row(i) ? int'(row_cand[i].bank) : int'(col_cand[i-NUM_ROW_CAND].bank);
  endfunction

  function automatic int cand_kind(input int i);
    return is_row(i) ? int'(row_cand[i].cmd) : ROW_CMDS + int'(col_cand[i-NUM_ROW_CAND].cmd);
  endfunction

  function automatic string cand_text(input int i);
    if (is_row(i))
      return $sformatf(
          "row[%0d] %s pc%0d bank %0d", i, row_cand[i].cmd.name(), row_cand[i].pc, row_cand[i].bank
      );
    return $sformatf(
        "col[%0d] %s pc%0d bank %0d",
        i - NUM_ROW_CAND,
        col_cand[i-NUM_ROW_CAND].cmd.name(),
        col_cand[i-NUM_ROW_CAND].pc,
        col_cand[i-NUM_ROW_CAND].bank
    );
  endfunction

  function automatic bit legal_in(input model_t m, input int i, input longint t);
    if (is_row(i)) return m.row_legal(row_cand[i].cmd, cand_pc(i), cand_bank(i), t);
    return m.col_legal(col_cand[i-NUM_ROW_CAND].cmd, cand_pc(i), cand_bank(i), t);
  endfunction

  function automatic void apply_to(input model_t m, input int i, input longint t);
    if (is_row(i)) m.apply_row(row_cand[i].cmd, cand_pc(i), cand_bank(i), int'(row_cand[i].row), t);
    else m.apply_col(col_cand[i-NUM_ROW_CAND].cmd, cand_pc(i), cand_bank(i), t);
  endfunction

  function automatic logic dut_ok(input int i, input int s);
    return is_row(i) ? row_ok[i][s] : col_ok[i-NUM_ROW_CAND][s];
  endfunction

  function automatic bit share_ok(input int r, input int c);
    return model.share_ok(
        row_cand[r].cmd,
        cand_pc(
            r
        ),
        cand_bank(
            r
        ),
        col_cand[c].cmd,
        int'(col_cand[c].pc),
        int'(col_cand[c].bank)
    );
  endfunction

  // bank state and act_soon against the model
  task automatic check_state();
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        state_checks++;
        if (bank_open[p][b] !== model.is_open[p][b])
          fail(ERR_STATE, $sformatf(
               "bank_open[%0d][%0d] %b, expected %b", p, b, bank_open[p][b], model.is_open[p][b]),
               "bank_open");
        else if (model.is_open[p][b] && bank_row[p][b] !== ROW_WIDTH'(model.open_row[p][b]))
          fail(ERR_STATE, $sformatf(
               "bank_row[%0d][%0d] %h, expected %h", p, b, bank_row[p][b], model.open_row[p][b]),
               "bank_row");
        if (act_soon[p][b] !== model.act_soon(p, b, cycle))
          fail(ERR_SOON, $sformatf(
               "act_soon[%0d][%0d] %b, expected %b (bank ready at slot %0d, now %0d: %s)",
               p,
               b,
               act_soon[p][b],
               model.act_soon(
                   p, b, cycle
               ),
               model.soon_ready(
                   p, b
               ),
               2 * cycle,
               model.soon_reasons(
                   p, b, 2 * cycle
               )
               ), $sformatf(
               "act_soon %b where %b, bank ready %0d slots ahead",
               act_soon[p][b],
               model.act_soon(
                   p, b, cycle
               ),
               later(
                   model.soon_ready(p, b) - 2 * cycle, -1
               )
               ));
      end
    end
  endtask

  // legality of every offered candidate, alone and in pairs
  task automatic evaluate();
    longint t0 = 2 * cycle;
    for (int i = 0; i < NUM_CAND; i++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        model_ok[i][s] = 1'b0;
        both_ok[i][s]  = 1'b0;
        seen_ok[i][s]  = 1'bx;
        if (!cand_valid(i)) continue;
        model_ok[i][s] = legal_in(model, i, t0 + longint'(s));
        legal_checks++;
        if (dut_ok(i, s) !== model_ok[i][s])
          fail(ERR_LEGAL, $sformatf(
               "%s slot %0d: ok %b, expected %b", cand_text(i), s, dut_ok(i, s), model_ok[i][s]),
               $sformatf("legal %s %s", kind_name(i), direction(dut_ok(i, s))));
        both_ok[i][s] = model_ok[i][s] && dut_ok(i, s) === 1'b1;
        seen_ok[i][s] = dut_ok(i, s);
      end
      if (cand_valid(i) && !model_ok[i][0] && model_ok[i][1]) odd_first[cand_kind(i)]++;
    end

    for (int a = 0; a < NUM_CAND; a++) begin
      for (int b = 0; b < NUM_CAND; b++) model_cross[a][b] = 1'b0;
      if (!model_ok[a][0]) continue;
      scratch.copy(model);
      apply_to(scratch, a, t0);
      for (int b = 0; b < NUM_CAND; b++) begin
        if (b == a || !model_ok[b][1]) continue;
        model_cross[a][b] = !legal_in(scratch, b, t0 + 1);
        cross_seen[cand_kind(a)][cand_kind(b)][model_cross[a][b]]++;
        pair_checks++;
        if (pair_cross[a][b] !== model_cross[a][b])
          fail(ERR_CROSS, $sformatf(
               "pair_cross %s then %s: %b, expected %b",
               cand_text(
                   a
               ),
               cand_text(
                   b
               ),
               pair_cross[a][b],
               model_cross[a][b]
               ), $sformatf(
               "pair_cross %s then %s, %s, %s",
               kind_name(
                   a
               ),
               kind_name(
                   b
               ),
               relation(
                   a, b
               ),
               direction(
                   !pair_cross[a][b]
               )
               ));
      end
    end

    for (int r = 0; r < NUM_ROW_CAND; r++) begin
      for (int c = 0; c < NUM_COL_CAND; c++) begin
        if (!(model_ok[r][0] && model_ok[NUM_ROW_CAND+c][0]) &&
            !(model_ok[r][1] && model_ok[NUM_ROW_CAND+c][1]))
          continue;
        pair_checks++;
        begin
          int row_kind = int'(row_cand[r].cmd);
          int col_kind = int'(col_cand[c].cmd);
          int verdict = share_ok(r, c) ? 0 : 1;
          same_seen[row_kind][col_kind][verdict]++;
        end
        if (pair_same[r][c] !== !share_ok(r, c))
          fail(ERR_SAME, $sformatf(
               "pair_same %s with %s: %b, expected %b",
               cand_text(
                   r
               ),
               cand_text(
                   NUM_ROW_CAND + c
               ),
               pair_same[r][c],
               !share_ok(
                   r, c
               )
               ), $sformatf(
               "pair_same %s with %s, %s, %s",
               kind_name(
                   r
               ),
               kind_name(
                   NUM_ROW_CAND + c
               ),
               relation(
                   r, NUM_ROW_CAND + c
               ),
               direction(
                   !pair_same[r][c]
               )
               ));
      end
    end
  endtask

  function automatic int col_index(input int c);
    return c < 0 ? -1 : NUM_ROW_CAND + c;
  endfunction

  function automatic bit cross_forbids(input int a, input int b);
    if (a < 0) return 1'b0;
    return model_cross[a][b] || pair_cross[a][b] !== 1'b0;
  endfunction

  function automatic bit same_forbids(input int r, input int c);
    if (r < 0) return 1'b0;
    return !share_ok(r, c) || pair_same[r][c] !== 1'b0;
  endfunction

  function automatic bit row_fits(input int i, input int s);
    if (!both_ok[i][s] || i == pick_row[0]) return 1'b0;
    if (s == 1 && (cross_forbids(pick_row[0], i) || cross_forbids(col_index(pick_col[0]), i)))
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit col_fits(input int c, input int s);
    int i = NUM_ROW_CAND + c;
    if (!both_ok[i][s] || c == pick_col[0]) return 1'b0;
    if (same_forbids(pick_row[s], c)) return 1'b0;
    if (s == 1 && (cross_forbids(pick_row[0], i) || cross_forbids(col_index(pick_col[0]), i)))
      return 1'b0;
    return 1'b1;
  endfunction

  // the packer: random among the commands that fit, or the directed ones
  task automatic pack();
    int choices[$];
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pick_row[s] = -1;
      pick_col[s] = -1;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (directed) begin
        if (want_row[s] >= 0 && row_fits(want_row[s], s)) pick_row[s] = want_row[s];
        if (want_col[s] >= 0 && col_fits(want_col[s], s)) pick_col[s] = want_col[s];
        continue;
      end
      choices.delete();
      for (int i = 0; i < NUM_ROW_CAND; i++) if (row_fits(i, s)) choices.push_back(i);
      if (choices.size() > 0 && $urandom_range(99) < issue_percent)
        pick_row[s] = choices[$urandom_range(choices.size()-1)];
      choices.delete();
      for (int c = 0; c < NUM_COL_CAND; c++) if (col_fits(c, s)) choices.push_back(c);
      if (choices.size() > 0 && $urandom_range(99) < issue_percent)
        pick_col[s] = choices[$urandom_range(choices.size()-1)];
    end
  endtask

  // issued slots, NOP slots carry random fields
  task automatic drive_issue();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      issue_row[s] = thb_row_slot_t'({$urandom(), $urandom()});
      issue_row[s].cmd = ROW_NOP;
      if (pick_row[s] >= 0) begin
        issue_row[s].cmd  = row_cand[pick_row[s]].cmd;
        issue_row[s].pc   = row_cand[pick_row[s]].pc;
        issue_row[s].bank = row_cand[pick_row[s]].bank;
        issue_row[s].row  = row_cand[pick_row[s]].row;
      end
      issue_col[s] = thb_col_slot_t'({$urandom(), $urandom()});
      issue_col[s].cmd = COL_NOP;
      if (pick_col[s] >= 0) begin
        issue_col[s].cmd   = col_cand[pick_col[s]].cmd;
        issue_col[s].pc    = col_cand[pick_col[s]].pc;
        issue_col[s].bank  = col_cand[pick_col[s]].bank;
        issue_col[s].col   = col_cand[pick_col[s]].col;
        issue_col[s].mr_op = col_cand[pick_col[s]].mr_op;
      end
    end
  endtask

  // the packer's own choice, replayed on a copy of the model
  task automatic check_packing();
    longint t0 = 2 * cycle;
    scratch.copy(model);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (pick_row[s] >= 0 && !legal_in(scratch, pick_row[s], t0 + longint'(s)))
        $fatal(1, "testbench packed %s illegally in slot %0d", cand_text(pick_row[s]), s);
      if (pick_col[s] >= 0 && !legal_in(scratch, col_index(pick_col[s]), t0 + longint'(s)))
        $fatal(
            1, "testbench packed %s illegally in slot %0d", cand_text(col_index(pick_col[s])), s
        );
      if (pick_row[s] >= 0 && pick_col[s] >= 0 && !share_ok(pick_row[s], pick_col[s]))
        $fatal(
            1,
            "testbench packed %s with %s",
            cand_text(
                pick_row[s]
            ),
            cand_text(
                col_index(pick_col[s])
            )
        );
      if (pick_row[s] >= 0) apply_to(scratch, pick_row[s], t0 + longint'(s));
      if (pick_col[s] >= 0) apply_to(scratch, col_index(pick_col[s]), t0 + longint'(s));
    end
  endtask

  // one cycle, entered at the falling edge with the candidates in place
  task automatic step();
    #1;
    check_state();
    evaluate();
    pack();
    check_packing();
    drive_issue();
    for (int i = 0; i < NUM_CAND; i++) issued[i] = 1'b0;
    @(posedge clk);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (pick_row[s] >= 0) begin
        apply_to(model, pick_row[s], 2 * cycle + longint'(s));
        issued[pick_row[s]] = 1'b1;
        row_issued_count[row_cand[pick_row[s]].cmd]++;
      end
      if (pick_col[s] >= 0) begin
        apply_to(model, NUM_ROW_CAND + pick_col[s], 2 * cycle + longint'(s));
        issued[NUM_ROW_CAND+pick_col[s]] = 1'b1;
        col_issued_count[col_cand[pick_col[s]].cmd]++;
      end
    end
    if (trace) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pick_row[s] >= 0)
          $display("%0t cycle %0d slot %0d: %s", $time, cycle, s, cand_text(pick_row[s]));
        if (pick_col[s] >= 0)
          $display(
              "%0t cycle %0d slot %0d: %s", $time, cycle, s, cand_text(NUM_ROW_CAND + pick_col[s])
          );
      end
    end
    cycle++;
    @(negedge clk);
  endtask

  // candidates
  function automatic thb_row_cand_t idle_row();
    thb_row_cand_t cand = thb_row_cand_t'({$urandom(), $urandom()});
    cand.valid = 1'b0;
    return cand;
  endfunction

  function automatic thb_col_cand_t idle_col();
    thb_col_cand_t cand = thb_col_cand_t'({$urandom(), $urandom(), $urandom()});
    cand.valid = 1'b0;
    return cand;
  endfunction

  function automatic thb_row_cand_t row_of(input thb_row_cmd_e cmd, input int p, input int b,
                                           input int row);
    thb_row_cand_t cand = idle_row();
    cand.valid = 1'b1;
    cand.cmd = cmd;
    cand.pc = p[0];
    cand.bank = MAX_BANK_WIDTH'(b);
    cand.row = MAX_ROW_WIDTH'(row);
    return cand;
  endfunction

  function automatic thb_col_cand_t col_of(input thb_col_cmd_e cmd, input int p, input int b);
    thb_col_cand_t cand = idle_col();
    cand.valid = 1'b1;
    cand.cmd = cmd;
    cand.pc = p[0];
    cand.bank = MAX_BANK_WIDTH'(b);
    if (b < NUM_BANKS) cand.row = MAX_ROW_WIDTH'(model.open_row[p][b]);
    return cand;
  endfunction

  function automatic int random_row();
    return $urandom_range(2 ** ROW_WIDTH - 1);
  endfunction

  function automatic int pick_bank(input int p, input bit want_open);
    int banks[$];
    for (int b = 0; b < NUM_BANKS; b++) if (model.is_open[p][b] == want_open) banks.push_back(b);
    if (banks.size() == 0) return $urandom_range(NUM_BANKS - 1);
    return banks[$urandom_range(banks.size()-1)];
  endfunction

  function automatic thb_row_cand_t random_act(input int p);
    if (quiet || $urandom_range(99) < 15) return idle_row();
    return row_of(ROW_ACT, p, pick_bank(p, $urandom_range(99) >= 15), random_row());
  endfunction

  function automatic thb_row_cand_t random_pre(input int p);
    if ($urandom_range(99) < (quiet ? 20 : 50)) return idle_row();
    return row_of(ROW_PRE, p, pick_bank(p, $urandom_range(99) >= 10), random_row());
  endfunction

  function automatic thb_row_cand_t random_maint();
    int p = $urandom_range(NUM_PC - 1);
    int draw = $urandom_range(99);
    // fields that a command does not use carry random values
    int any_bank = $urandom_range(2 ** MAX_BANK_WIDTH - 1);
    if (model.power == PWR_POWER_DOWN)
      return draw < 60 ? row_of(ROW_PDX, p, any_bank, 0) : idle_row();
    if (model.power == PWR_SELF_REF)
      return draw < 60 ? row_of(ROW_SRX, p, any_bank, 0) : idle_row();
    if ($urandom_range(99) < (quiet ? 50 : 70)) return idle_row();
    if (draw < 15) return row_of(ROW_PRE, p, pick_bank(p, 1'b1), 0);
    if (draw < 35) return row_of(ROW_PREA, p, any_bank, 0);
    if (draw < 60) return row_of(ROW_REFSB, p, pick_bank(p, 1'b0), 0);
    if (draw < 78) return row_of(ROW_REF, p, any_bank, 0);
    if (draw < 88) return row_of(ROW_PDE, p, any_bank, 0);
    return row_of(ROW_SRE, p, any_bank, 0);
  endfunction

  function automatic thb_row_cand_t random_init_row();
    if ($urandom_range(99) >= 4) return idle_row();
    return row_of(ROW_PREA, $urandom_range(NUM_PC - 1), $urandom_range(2 ** MAX_BANK_WIDTH - 1), 0);
  endfunction

  function automatic thb_col_cand_t random_col(input int p);
    thb_col_cand_t cand;
    int draw = $urandom_range(99);
    int b;
    if (quiet ? draw < 60 : draw < 15) return idle_col();
    b = pick_bank(p, $urandom_range(99) >= 10);
    draw = $urandom_range(99);
    cand = col_of(draw < 35 ? COL_RD : draw < 50 ? COL_RDA : draw < 85 ? COL_WR : COL_WRA, p, b);
    if (!model.is_open[p][b]) cand.row = MAX_ROW_WIDTH'(random_row());
    cand.col = ATOM_COL_WIDTH'($urandom());
    return cand;
  endfunction

  function automatic thb_col_cand_t random_init_col();
    thb_col_cand_t cand;
    if ($urandom_range(99) >= (quiet ? 15 : 3)) return idle_col();
    cand = col_of(COL_MRS, 0, $urandom_range(NUM_MR - 1));
    cand.pc = 1'($urandom());
    cand.bank[MAX_BANK_WIDTH-1] = 1'($urandom());
    cand.mr_op = MR_OP_WIDTH'($urandom());
    return cand;
  endfunction

  // an offer that the sources could still hold
  function automatic bit row_still_valid(input thb_row_cand_t cand);
    if (!cand.valid) return 1'b0;
    if (cand.cmd == ROW_PDX) return model.power == PWR_POWER_DOWN;
    if (cand.cmd == ROW_SRX) return model.power == PWR_SELF_REF;
    return model.power == PWR_ACTIVE;
  endfunction

  function automatic bit col_still_valid(input thb_col_cand_t cand);
    if (!cand.valid) return 1'b0;
    if (cand.cmd == COL_MRS) return 1'b1;
    return !model.is_open[int'(cand.pc)][int'(cand.bank)] ||
        model.open_row[int'(cand.pc)][int'(cand.bank)] == int'(cand.row);
  endfunction

  // sources hold an offer until it issues, or replace it
  task automatic random_candidates();
    for (int p = 0; p < NUM_PC; p++) begin
      if (issued[2*p] || !row_still_valid(row_cand[2*p]) || $urandom_range(99) < 30)
        row_cand[2*p] = random_act(p);
      if (issued[2*p+1] || !row_still_valid(row_cand[2*p+1]) || $urandom_range(99) < 30)
        row_cand[2*p+1] = random_pre(p);
      if (issued[NUM_ROW_CAND+p] || !col_still_valid(col_cand[p]) || $urandom_range(99) < 30)
        col_cand[p] = random_col(p);
    end
    if (issued[RC_MAINT] || !row_still_valid(row_cand[RC_MAINT]) || $urandom_range(99) < 30)
      row_cand[RC_MAINT] = random_maint();
    if (issued[RC_INIT] || !row_still_valid(row_cand[RC_INIT]) || $urandom_range(99) < 30)
      row_cand[RC_INIT] = random_init_row();
    if (issued[NUM_ROW_CAND+CC_INIT] || $urandom_range(99) < 30)
      col_cand[CC_INIT] = random_init_col();
    for (int i = 0; i < NUM_ROW_CAND; i++)
      if (row_cand[i].valid && row_cand[i].cmd != ROW_ACT)
        row_cand[i].row = MAX_ROW_WIDTH'($urandom());
  endtask

  task automatic clear_candidates();
    for (int i = 0; i < NUM_ROW_CAND; i++) row_cand[i] = idle_row();
    for (int c = 0; c < NUM_COL_CAND; c++) col_cand[c] = idle_col();
    for (int i = 0; i < NUM_CAND; i++) issued[i] = 1'b0;
  endtask

  // timing register sets
  function automatic thb_timing_t reference_timing();
    thb_timing_t t;
    t.rl = 16;
    t.wl = 6;
    t.trcd = 12;
    t.trp = 12;
    t.tras = 28;
    t.trc = 40;
    t.trrd = 4;
    t.tfaw = 20;
    t.tccd = 2;
    t.twtr = 6;
    t.trtw = 14;
    t.twr = 13;
    t.trtp = 4;
    t.trrefd = 7;
    t.txp = 7;
    t.tcke = 5;
    t.tmrd = 8;
    t.trfc = 298;
    t.trfcsb = 136;
    t.txs = 306;
    t.trefi = 3315;
    return t;
  endfunction

  function automatic thb_timing_t uniform_timing(input int value);
    thb_timing_t t;
    t.rl = TIMING_WIDTH'(value);
    t.wl = TIMING_WIDTH'(value);
    t.trcd = TIMING_WIDTH'(value);
    t.trp = TIMING_WIDTH'(value);
    t.tras = TIMING_WIDTH'(value);
    t.trc = TIMING_WIDTH'(value);
    t.trrd = TIMING_WIDTH'(value);
    t.tfaw = TIMING_WIDTH'(value);
    t.tccd = TIMING_WIDTH'(value);
    t.twtr = TIMING_WIDTH'(value);
    t.trtw = TIMING_WIDTH'(value);
    t.twr = TIMING_WIDTH'(value);
    t.trtp = TIMING_WIDTH'(value);
    t.trrefd = TIMING_WIDTH'(value);
    t.txp = TIMING_WIDTH'(value);
    t.tcke = TIMING_WIDTH'(value);
    t.tmrd = TIMING_WIDTH'(value);
    t.trfc = LONG_TIMING_WIDTH'(value);
    t.trfcsb = LONG_TIMING_WIDTH'(value);
    t.txs = LONG_TIMING_WIDTH'(value);
    t.trefi = REFI_WIDTH'(3315);
    return t;
  endfunction

  function automatic thb_timing_t random_timing(input int low, input int high, input int long_low,
                                                input int long_high);
    thb_timing_t t;
    t.rl = TIMING_WIDTH'($urandom_range(high, low));
    t.wl = TIMING_WIDTH'($urandom_range(high, low));
    t.trcd = TIMING_WIDTH'($urandom_range(high, low));
    t.trp = TIMING_WIDTH'($urandom_range(high, low));
    t.tras = TIMING_WIDTH'($urandom_range(high, low));
    t.trc = TIMING_WIDTH'($urandom_range(high, low));
    t.trrd = TIMING_WIDTH'($urandom_range(high, low));
    t.tfaw = TIMING_WIDTH'($urandom_range(high, low));
    t.tccd = TIMING_WIDTH'($urandom_range(high, low));
    t.twtr = TIMING_WIDTH'($urandom_range(high, low));
    t.trtw = TIMING_WIDTH'($urandom_range(high, low));
    t.twr = TIMING_WIDTH'($urandom_range(high, low));
    t.trtp = TIMING_WIDTH'($urandom_range(high, low));
    t.trrefd = TIMING_WIDTH'($urandom_range(high, low));
    t.txp = TIMING_WIDTH'($urandom_range(high, low));
    t.tcke = TIMING_WIDTH'($urandom_range(high, low));
    t.tmrd = TIMING_WIDTH'($urandom_range(high, low));
    t.trfc = LONG_TIMING_WIDTH'($urandom_range(long_high, long_low));
    t.trfcsb = LONG_TIMING_WIDTH'($urandom_range(long_high, long_low));
    t.txs = LONG_TIMING_WIDTH'($urandom_range(long_high, long_low));
    t.trefi = REFI_WIDTH'(3315);
    return t;
  endfunction

  task automatic random_delay();
    case ($urandom_range(
        3
    ))
      0: #1;
      1: #3;
      2: #6;
      default: #8;
    endcase
  endtask

  // reset at any point of a cycle, usually with traffic under way, and load a new register set.
  // The issue slots carry commands throughout the reset, and the engine must ignore them.
  task automatic restart(input string name, input thb_timing_t timing);
    phase = name;
    if (trace) $display("%0t restart: %s", $time, name);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pick_row[s] = -1;
      pick_col[s] = -1;
    end
    drive_issue();
    random_delay();
    rst_n = 1'b0;
    clear_candidates();
    directed = 1'b0;
    rcfg = '0;
    rcfg.timing = timing;
    model.load(timing);
    model.clear();
    repeat (3) begin
      @(negedge clk);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        issue_row[s] = thb_row_slot_t'({$urandom(), $urandom()});
        issue_row[s].cmd = thb_row_cmd_e'($urandom_range(int'(ROW_SRX), int'(ROW_ACT)));
        issue_col[s] = thb_col_slot_t'({$urandom(), $urandom()});
        issue_col[s].cmd = thb_col_cmd_e'($urandom_range(int'(COL_MRS), int'(COL_RD)));
      end
    end

    // the first step after this is the first cycle out of reset
    @(negedge clk);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pick_row[s] = -1;
      pick_col[s] = -1;
    end
    drive_issue();
    cycle = 0;
    rst_n = 1'b1;
  endtask

  task automatic run_random(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      if (n % 400 == 0) begin
        quiet = $urandom_range(99) < 30;
        issue_percent = $urandom_range(99) < 25 ? 30 : 85;
      end
      random_candidates();
      step();
    end
    clear_candidates();
  endtask

  // directed boundaries. Each rule is a short script of offers and issues, run by one interpreter,
  // because Verilator inlines every call site of a task that waits on the clock.
  typedef enum int {
    OP_RESTART,
    OP_OFFER,
    OP_ISSUE,
    OP_EXPECT
  } op_e;

  typedef struct {
    op_e         op;
    bit          is_col;
    int          cmd;
    int          pc;
    int          bank;
    int          slot;
    int          ref_a;
    longint      offset_a;
    int          ref_b;
    longint      offset_b;
    thb_timing_t timing;
    string       name;
  } op_t;

  op_t script[$];

  function automatic int row_index(input thb_row_cmd_e cmd, input int p);
    case (cmd)
      ROW_ACT: return 2 * p;
      ROW_PRE: return 2 * p + 1;
      default: return RC_MAINT;
    endcase
  endfunction

  function automatic int offer_row(input thb_row_cmd_e cmd, input int p, input int b);
    int i = row_index(cmd, p);
    row_cand[i] = row_of(cmd, p, b, random_row());
    return i;
  endfunction

  function automatic int offer_col(input thb_col_cmd_e cmd, input int p, input int b);
    int c = cmd == COL_MRS ? CC_INIT : p;
    col_cand[c] = col_of(cmd, p, b);
    return NUM_ROW_CAND + c;
  endfunction

  function automatic void withdraw(input int i);
    if (is_row(i)) row_cand[i] = idle_row();
    else col_cand[i-NUM_ROW_CAND] = idle_col();
  endfunction

  function automatic op_t new_op(input op_e op);
    op_t entry;
    entry.op = op;
    entry.is_col = 1'b0;
    entry.cmd = 0;
    entry.pc = 0;
    entry.bank = 0;
    entry.slot = 0;
    entry.ref_a = 0;
    entry.offset_a = 0;
    entry.ref_b = -1;
    entry.offset_b = 0;
    entry.timing = '0;
    entry.name = "";
    return entry;
  endfunction

  function automatic void add_restart(input string name, input thb_timing_t timing);
    op_t entry = new_op(OP_RESTART);
    entry.name   = name;
    entry.timing = timing;
    script.push_back(entry);
  endfunction

  function automatic void add_row(input op_e op, input thb_row_cmd_e cmd, input int p, input int b,
                                  input int s = 0);
    op_t entry = new_op(op);
    entry.cmd  = int'(cmd);
    entry.pc   = p;
    entry.bank = b;
    entry.slot = s;
    script.push_back(entry);
  endfunction

  function automatic void add_col(input op_e op, input thb_col_cmd_e cmd, input int p, input int b,
                                  input int s = 0);
    op_t entry = new_op(op);
    entry.is_col = 1'b1;
    entry.cmd = int'(cmd);
    entry.pc = p;
    entry.bank = b;
    entry.slot = s;
    script.push_back(entry);
  endfunction

  // the command just added is expected first legal at max(issue a + offset a, issue b + offset b)
  function automatic void expect_at(input string name, input int ref_a, input longint offset_a,
                                    input int ref_b = -1, input longint offset_b = 0);
    script[$].name = name;
    script[$].ref_a = ref_a;
    script[$].offset_a = offset_a;
    script[$].ref_b = ref_b;
    script[$].offset_b = offset_b;
  endfunction

  task automatic directed_step();
    directed = 1'b1;
    step();
    directed = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      want_row[s] = -1;
      want_col[s] = -1;
    end
  endtask

  task automatic run_script();
    longint issue_slot[$];
    string  name;
    foreach (script[n]) begin
      op_t entry = script[n];
      int  i;
      if (entry.op == OP_RESTART) begin
        name = entry.name;
        issue_slot.delete();
        restart(name, entry.timing);
        continue;
      end
      i = entry.is_col ? offer_col(thb_col_cmd_e'(entry.cmd), entry.pc, entry.bank) :
          offer_row(thb_row_cmd_e'(entry.cmd), entry.pc, entry.bank);

      // issue in the given slot as soon as the command may go there
      if (entry.op == OP_ISSUE) begin
        int waited = 0;
        do begin
          if (is_row(i)) want_row[entry.slot] = i;
          else want_col[entry.slot] = i - NUM_ROW_CAND;
          directed_step();
          waited++;
        end while (!issued[i] && waited < MAX_WAIT);
        if (!issued[i])
          fail(ERR_DIRECTED, $sformatf(
               "%s: %s never went in slot %0d", name, cand_text(i), entry.slot));
        issue_slot.push_back(2 * (cycle - 1) + longint'(entry.slot));
        withdraw(i);
      end

      // offer alone, issue nothing, and compare the first legal slot with the rule
      if (entry.op == OP_EXPECT) begin
        longint first = -1;
        // issue -1 stands for slot 0 of the first cycle after reset
        longint origin = entry.ref_a >= 0 ? issue_slot[entry.ref_a] : 0;
        longint expected = origin + entry.offset_a;
        int waited = 0;
        if (entry.ref_b >= 0) expected = later(expected, issue_slot[entry.ref_b] + entry.offset_b);
        // a rule that expired before the first slot still open to observation
        expected = later(expected, 2 * cycle);
        while (first < 0 && waited < MAX_WAIT) begin
          directed_step();
          waited++;
          if (seen_ok[i][0] === 1'b1) first = 2 * (cycle - 1);
          else if (seen_ok[i][1] === 1'b1) first = 2 * (cycle - 1) + 1;
        end
        directed_checks++;
        if (first != expected)
          fail(ERR_DIRECTED, $sformatf(
               "%s %s: %s first legal %0d slots after the earlier command, expected %0d",
               name,
               entry.name,
               cand_text(
                   i
               ),
               first - origin,
               expected - origin
               ), $sformatf("directed %s %s", name, entry.name));
        withdraw(i);
      end
    end
    script.delete();
  endtask

  function automatic thb_timing_t with_value(input string field, input longint value);
    thb_timing_t t = uniform_timing(2);
    case (field)
      "rl": t.rl = TIMING_WIDTH'(value);
      "wl": t.wl = TIMING_WIDTH'(value);
      "trcd": t.trcd = TIMING_WIDTH'(value);
      "trp": t.trp = TIMING_WIDTH'(value);
      "tras": t.tras = TIMING_WIDTH'(value);
      "trc": t.trc = TIMING_WIDTH'(value);
      "trrd": t.trrd = TIMING_WIDTH'(value);
      "tfaw": t.tfaw = TIMING_WIDTH'(value);
      "tccd": t.tccd = TIMING_WIDTH'(value);
      "twtr": t.twtr = TIMING_WIDTH'(value);
      "trtw": t.trtw = TIMING_WIDTH'(value);
      "twr": t.twr = TIMING_WIDTH'(value);
      "trtp": t.trtp = TIMING_WIDTH'(value);
      "trrefd": t.trrefd = TIMING_WIDTH'(value);
      "txp": t.txp = TIMING_WIDTH'(value);
      "tcke": t.tcke = TIMING_WIDTH'(value);
      "tmrd": t.tmrd = TIMING_WIDTH'(value);
      "trfc": t.trfc = LONG_TIMING_WIDTH'(value);
      "trfcsb": t.trfcsb = LONG_TIMING_WIDTH'(value);
      "txs": t.txs = LONG_TIMING_WIDTH'(value);
      default: $fatal(1, "no timing field %s", field);
    endcase
    return t;
  endfunction

  // one rule at one value, with the earlier command in slot s; issues count from 0 after each restart
  function automatic void boundary(input string rule, input longint v, input int s);
    string name = $sformatf("%s=%0d from slot %0d", rule, v, s);
    thb_timing_t t;
    case (rule)
      "trcd_rd", "trcd_wr": begin
        thb_col_cmd_e cmd = rule == "trcd_rd" ? COL_RD : COL_WR;
        add_restart(name, with_value("trcd", v));
        add_col(OP_OFFER, cmd, 0, 3);
        add_row(OP_ISSUE, ROW_ACT, 0, 3, s);
        add_col(OP_EXPECT, cmd, 0, 3);
        expect_at("act to column", 0, v);
      end
      "tras": begin
        add_restart(name, with_value("tras", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 3, s);
        add_row(OP_EXPECT, ROW_PRE, 0, 3);
        expect_at("act to pre", 0, v);
      end
      "trp": begin
        add_restart(name, with_value("trp", v));
        add_row(OP_ISSUE, ROW_ACT, 1, 5, 0);
        add_row(OP_OFFER, ROW_ACT, 1, 5);
        add_row(OP_ISSUE, ROW_PRE, 1, 5, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 5);
        expect_at("pre to act", 1, v);
      end
      "trc": begin
        add_restart(name, with_value("trc", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 2, s);
        add_row(OP_ISSUE, ROW_PRE, 0, 2, 0);
        add_row(OP_EXPECT, ROW_ACT, 0, 2);
        expect_at("act to act", 0, v, 1, 2);
      end
      "trrd": begin
        add_restart(name, with_value("trrd", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 1, s);
        add_row(OP_EXPECT, ROW_ACT, 0, 2);
        expect_at("act to act", 0, v);
        add_restart(name, with_value("trrd", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 1, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 1);
        expect_at("act to act of the other pc", 0, 2);
      end
      "tfaw": begin
        add_restart(name, with_value("tfaw", v));
        add_row(OP_ISSUE, ROW_ACT, 1, 0, s);
        add_row(OP_ISSUE, ROW_ACT, 1, 1, 0);
        add_row(OP_ISSUE, ROW_ACT, 1, 2, 1);
        add_row(OP_ISSUE, ROW_ACT, 1, 3, 0);
        add_row(OP_EXPECT, ROW_ACT, 1, 4);
        expect_at("fifth act", 0, v, 3, 2);
      end
      "trrefd": begin
        add_restart(name, with_value("trrefd", v));
        add_row(OP_ISSUE, ROW_REFSB, 0, 1, s);
        add_row(OP_EXPECT, ROW_ACT, 0, 2);
        expect_at("refsb to act", 0, v);
        add_restart(name, with_value("trrefd", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 1, s);
        add_row(OP_EXPECT, ROW_REFSB, 0, 2);
        expect_at("act to refsb", 0, v);
        add_restart(name, with_value("trrefd", v));
        add_row(OP_ISSUE, ROW_REFSB, 0, 1, s);
        add_row(OP_EXPECT, ROW_REFSB, 0, 2);
        expect_at("refsb to refsb", 0, v);
      end
      "tccd_rd", "tccd_wr": begin
        thb_col_cmd_e cmd = rule == "tccd_rd" ? COL_RD : COL_WR;
        add_restart(name, with_value("tccd", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 1, 0);
        add_row(OP_ISSUE, ROW_ACT, 0, 2, 0);
        add_col(OP_ISSUE, cmd, 0, 1, s);
        add_col(OP_EXPECT, cmd, 0, 2);
        expect_at("column to column", 2, v);
      end
      "twtr", "wl": begin
        t = with_value(rule, v);
        add_restart(name, t);
        add_row(OP_ISSUE, ROW_ACT, 1, 1, 0);
        add_col(OP_ISSUE, COL_WR, 1, 1, s);
        add_col(OP_EXPECT, COL_RD, 1, 1);
        expect_at("wr to rd", 1, longint'(t.wl) + 2 + longint'(t.twtr));
      end
      "trtw": begin
        add_restart(name, with_value("trtw", v));
        add_row(OP_ISSUE, ROW_ACT, 1, 1, 0);
        add_col(OP_ISSUE, COL_RD, 1, 1, s);
        add_col(OP_EXPECT, COL_WR, 1, 1);
        expect_at("rd to wr", 1, v);
      end
      "twr": begin
        add_restart(name, with_value("twr", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 7, 0);
        add_col(OP_ISSUE, COL_WR, 0, 7, s);
        add_row(OP_EXPECT, ROW_PRE, 0, 7);
        expect_at("wr to pre", 1, 2 + 2 + v);
      end
      "wl_twr": begin
        t = with_value("wl", v);
        t.twr = TIMING_WIDTH'(v);
        add_restart(name, t);
        add_row(OP_ISSUE, ROW_ACT, 1, 7, 0);
        add_col(OP_ISSUE, COL_WR, 1, 7, s);
        add_row(OP_EXPECT, ROW_PRE, 1, 7);
        expect_at("wr to pre", 1, 2 * v + 2);
      end
      "rda_twr": begin
        t = with_value("twr", v);
        t.trp = 3;
        add_restart(name, t);
        add_row(OP_ISSUE, ROW_ACT, 0, 6, 0);
        add_col(OP_ISSUE, COL_WR, 0, 6, 1);
        add_col(OP_ISSUE, COL_RDA, 0, 6, s);
        add_row(OP_EXPECT, ROW_ACT, 0, 6);
        expect_at("write recovery before the implied precharge", 1, 4 + v + 3, 2, 2 + 3);
      end
      "wra_trtp": begin
        t = with_value("trtp", v);
        t.trp = 3;
        add_restart(name, t);
        add_row(OP_ISSUE, ROW_ACT, 1, 6, 0);
        add_col(OP_ISSUE, COL_RD, 1, 6, 1);
        add_col(OP_ISSUE, COL_WRA, 1, 6, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 6);
        expect_at("read to precharge before the implied precharge", 1, v + 3, 2, 4 + 2 + 3);
      end
      "reset": begin
        add_restart(name, with_value("trcd", v));
        add_row(OP_EXPECT, ROW_ACT, s, 3);
        expect_at("first command after reset", -1, 4);
      end
      "trtp": begin
        add_restart(name, with_value("trtp", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 7, 0);
        add_col(OP_ISSUE, COL_RD, 0, 7, s);
        add_row(OP_EXPECT, ROW_PRE, 0, 7);
        expect_at("rd to pre", 1, v);
      end
      "rda_trtp", "rda_tras": begin
        t = with_value(rule == "rda_trtp" ? "trtp" : "tras", v);
        t.trp = 5;
        add_restart(name, t);
        add_row(OP_ISSUE, ROW_ACT, 0, 4, 0);
        add_col(OP_ISSUE, COL_RDA, 0, 4, s);
        add_row(OP_EXPECT, ROW_ACT, 0, 4);
        expect_at("rda to act", 1, longint'(t.trtp) + 5, 0, longint'(t.tras) + 5);
      end
      "wra_twr", "wra_tras": begin
        t = with_value(rule == "wra_twr" ? "twr" : "tras", v);
        t.trp = 3;
        add_restart(name, t);
        add_row(OP_ISSUE, ROW_ACT, 1, 4, 0);
        add_col(OP_ISSUE, COL_WRA, 1, 4, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 4);
        expect_at("wra to act", 1, 4 + longint'(t.twr) + 3, 0, longint'(t.tras) + 3);
      end
      "trfc": begin
        add_restart(name, with_value("trfc", v));
        add_row(OP_ISSUE, ROW_REF, 0, 0, s);
        add_row(OP_EXPECT, ROW_ACT, 0, 5);
        expect_at("ref to act", 0, v);
        add_restart(name, with_value("trfc", v));
        add_row(OP_ISSUE, ROW_REF, 0, 0, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 5);
        expect_at("ref to act of the other pc", 0, 1);
      end
      "trfcsb": begin
        add_restart(name, with_value("trfcsb", v));
        add_row(OP_ISSUE, ROW_REFSB, 1, 6, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 6);
        expect_at("refsb to act", 0, v);
      end
      "tcke_pd", "tcke_sr": begin
        add_restart(name, with_value("tcke", v));
        add_row(OP_ISSUE, rule == "tcke_pd" ? ROW_PDE : ROW_SRE, 0, 0, s);
        add_row(OP_EXPECT, rule == "tcke_pd" ? ROW_PDX : ROW_SRX, 0, 0);
        expect_at("entry to exit", 0, v);
      end
      "txp": begin
        add_restart(name, with_value("txp", v));
        add_row(OP_ISSUE, ROW_PDE, 0, 0, 0);
        add_row(OP_ISSUE, ROW_PDX, 0, 0, s);
        add_row(OP_EXPECT, ROW_ACT, 1, 3);
        expect_at("pdx to act", 1, v);
      end
      "txs": begin
        add_restart(name, with_value("txs", v));
        add_row(OP_ISSUE, ROW_SRE, 0, 0, 0);
        add_row(OP_ISSUE, ROW_SRX, 0, 0, s);
        add_col(OP_EXPECT, COL_MRS, 0, 3);
        expect_at("srx to mrs", 1, v);
      end
      "tmrd": begin
        add_restart(name, with_value("tmrd", v));
        add_col(OP_ISSUE, COL_MRS, 0, 1, s);
        add_row(OP_EXPECT, ROW_ACT, 0, 0);
        expect_at("mrs to act", 0, v);
        add_restart(name, with_value("tmrd", v));
        add_col(OP_ISSUE, COL_MRS, 0, 1, s);
        add_col(OP_EXPECT, COL_MRS, 0, 2);
        expect_at("mrs to mrs", 0, v);
      end
      "rl": begin
        add_restart(name, with_value("rl", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 1, 0);
        add_col(OP_ISSUE, COL_RD, 0, 1, s);
        add_row(OP_EXPECT, ROW_PDE, 0, 0);
        expect_at("rd to pde", 1, v + 2);
      end
      "twr_pde": begin
        add_restart(name, with_value("twr", v));
        add_row(OP_ISSUE, ROW_ACT, 1, 1, 0);
        add_col(OP_ISSUE, COL_WR, 1, 1, s);
        add_row(OP_EXPECT, ROW_PDE, 0, 0);
        expect_at("wr to pde", 1, 4 + v);
      end
      "row_bus": begin
        add_restart(name, with_value("trrd", v));
        add_row(OP_ISSUE, ROW_ACT, 0, 1, s);
        add_row(OP_EXPECT, ROW_PRE, 1, 2);
        expect_at("act to row command of the other pc", 0, 2);
      end
      default: $fatal(1, "no rule %s", rule);
    endcase
  endfunction

  function automatic void build_directed();
    string short_rules[$] = '{
        "trcd_rd",
        "trcd_wr",
        "tras",
        "trp",
        "trc",
        "trrd",
        "tfaw",
        "trrefd",
        "tccd_rd",
        "tccd_wr",
        "twtr",
        "wl",
        "trtw",
        "twr",
        "trtp",
        "rda_trtp",
        "rda_tras",
        "wra_twr",
        "wra_tras",
        "wl_twr",
        "rda_twr",
        "wra_trtp",
        "reset",
        "tcke_pd",
        "tcke_sr",
        "txp",
        "tmrd",
        "rl",
        "twr_pde",
        "row_bus"
    };
    string long_rules[$] = '{"trfc", "trfcsb", "txs"};
    longint short_values[$] = '{2, 3, 8, 13, 40, 255};
    longint long_values[$] = '{2, 3, 136, 299, 1023};
    foreach (short_rules[r]) begin
      foreach (short_values[v]) begin
        for (int s = 0; s < NUM_SLOTS; s++) boundary(short_rules[r], short_values[v], s);
      end
    end
    foreach (long_rules[r]) begin
      foreach (long_values[v]) begin
        for (int s = 0; s < NUM_SLOTS; s++) boundary(long_rules[r], long_values[v], s);
      end
    end
  endfunction

  int random_cycles = 40000;
  string phases[5] = '{
      "random minimum",
      "random reference",
      "random small",
      "random large",
      "random maximum"
  };

  function automatic thb_timing_t phase_timing(input int n);
    case (n)
      0: return uniform_timing(2);
      1: return reference_timing();
      2: return random_timing(2, 9, 2, 24);
      3: return random_timing(10, 60, 60, 400);
      default: return random_timing(240, 255, 1000, 1023);
    endcase
  endfunction

  initial begin
    void'($value$plusargs("CYCLES=%d", random_cycles));
    trace = $test$plusargs("TRACE");
    rcfg  = '0;
    clear_candidates();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      want_row[s] = -1;
      want_col[s] = -1;
    end

    build_directed();
    run_script();

    foreach (phases[n]) begin
      restart(phases[n], phase_timing(n));
      run_random(n == 4 ? random_cycles / 2 : random_cycles);
    end

    report();
    $finish;
  end

  function automatic string any_kind_name(input int kind);
    thb_row_cmd_e row_cmd;
    thb_col_cmd_e col_cmd;
    if (kind < ROW_CMDS) begin
      row_cmd = thb_row_cmd_e'(kind);
      return row_cmd.name();
    end
    col_cmd = thb_col_cmd_e'(kind - ROW_CMDS);
    return col_cmd.name();
  endfunction

  // command pairs in slot 0 and slot 1 that were checked, with either verdict
  task automatic report_pairs();
    int forbidden = 0;
    int allowed = 0;
    for (int a = 0; a < ROW_CMDS + COL_CMDS; a++) begin
      for (int b = 0; b < ROW_CMDS + COL_CMDS; b++) begin
        if (cross_seen[a][b][1] > 0) forbidden++;
        if (cross_seen[a][b][0] > 0) allowed++;
        if ($test$plusargs("PAIRS") && cross_seen[a][b][0] + cross_seen[a][b][1] > 0)
          $display(
              "pair %s then %s: forbidden %0d, allowed %0d",
              any_kind_name(
                  a
              ),
              any_kind_name(
                  b
              ),
              cross_seen[a][b][1],
              cross_seen[a][b][0]
          );
      end
    end
    $display("command pairs across slots: %0d seen forbidden, %0d seen allowed", forbidden,
             allowed);
    forbidden = 0;
    allowed   = 0;
    for (int r = 0; r < ROW_CMDS; r++) begin
      for (int c = 0; c < COL_CMDS; c++) begin
        if (same_seen[r][c][1] > 0) forbidden++;
        if (same_seen[r][c][0] > 0) allowed++;
        if ($test$plusargs("PAIRS") && same_seen[r][c][0] + same_seen[r][c][1] > 0)
          $display(
              "pair %s with %s: forbidden %0d, allowed %0d",
              any_kind_name(
                  r
              ),
              any_kind_name(
                  ROW_CMDS + c
              ),
              same_seen[r][c][1],
              same_seen[r][c][0]
          );
      end
    end
    $display("command pairs in one slot: %0d seen forbidden, %0d seen allowed", forbidden, allowed);
  endtask

  task automatic report();
    $display("legality checks %0d, pair checks %0d, state checks %0d, directed checks %0d",
             legal_checks, pair_checks, state_checks, directed_checks);
    for (int c = 1; c < ROW_CMDS; c++) begin
      thb_row_cmd_e cmd = thb_row_cmd_e'(c);
      $display("issued %s %0d, first legal in slot 1: %0d", cmd.name(), row_issued_count[c],
               odd_first[c]);
      if (row_issued_count[c] == 0) fail(ERR_DIRECTED, $sformatf("%s never issued", cmd.name()));
    end
    for (int c = 1; c < COL_CMDS; c++) begin
      thb_col_cmd_e cmd = thb_col_cmd_e'(c);
      $display("issued %s %0d, first legal in slot 1: %0d", cmd.name(), col_issued_count[c],
               odd_first[ROW_CMDS+c]);
      if (col_issued_count[c] == 0) fail(ERR_DIRECTED, $sformatf("%s never issued", cmd.name()));
    end
    $display(
        "errors: legal %0d, pair_cross %0d, pair_same %0d, bank state %0d, act_soon %0d, directed %0d",
        errors[ERR_LEGAL], errors[ERR_CROSS], errors[ERR_SAME], errors[ERR_STATE],
        errors[ERR_SOON], errors[ERR_DIRECTED]);
    report_pairs();
    foreach (signature_count[key]) $display("mismatch %6d  %s", signature_count[key], key);
    if (total_errors() == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
  endtask

  initial begin
    #(64'd2_000_000_000);
    $error("TEST FAILED: timeout");
    $finish;
  end

endmodule
