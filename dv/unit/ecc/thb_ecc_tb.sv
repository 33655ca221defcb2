module thb_ecc_tb;
  import thb_pkg::*;

  localparam int unsigned WORD_WIDTH = 64;
  localparam int unsigned CHECK_WIDTH = 8;
  localparam int unsigned CODEWORD_WIDTH = WORD_WIDTH + CHECK_WIDTH;
  localparam int unsigned CYCLE = 10;
  localparam int unsigned SINGLE_WORDS = 40;
  localparam int unsigned PAIR_WORDS = 2;
  localparam int unsigned PAIR_SAMPLES = 12000;
  localparam int unsigned MIXED_ATOMS = 6000;
  localparam int unsigned BYPASS_ATOMS = 2000;

  typedef logic [CODEWORDS_PER_ATOM-1:0] codeword_mask_t;

  // one atom through the decoder
  typedef struct {
    logic                  active;
    thb_atom_t             atom;
    thb_dec_tag_t          tag;
    logic [ATOM_WIDTH-1:0] expect_data;
    codeword_mask_t        expect_ce;
    codeword_mask_t        expect_ue;
  } job_t;

  logic                                              clk = 1'b0;
  logic                                              rst_n;
  thb_rcfg_t                                         rcfg;

  logic         [NUM_PC-1:0]                         dec_in_valid;
  thb_atom_t    [NUM_PC-1:0]                         dec_in;
  thb_dec_tag_t [NUM_PC-1:0]                         dec_in_tag;
  logic         [NUM_PC-1:0]                         dec_out_valid;
  thb_atom_t    [NUM_PC-1:0]                         dec_out;
  thb_dec_tag_t [NUM_PC-1:0]                         dec_out_tag;
  logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] dec_out_ce;
  logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] dec_out_ue;
  logic         [NUM_PC-1:0][        ATOM_WIDTH-1:0] enc_data;
  logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] enc_poison;
  logic         [NUM_PC-1:0][  ATOM_CHECK_WIDTH-1:0] enc_check;
  thb_rmw_err_t [NUM_PC-1:0]                         rmw_err;
  logic         [NUM_PC-1:0]                         phy_err;
  logic         [NUM_PC-1:0]                         par_ca;
  logic         [NUM_PC-1:0]                         par_wd;
  logic         [NUM_PC-1:0]                         par_rd;
  thb_err_log_t                                      log;
  thb_irq_t                                          irq_event;

  thb_ecc #(
      .CFG(THB_CFG_DEFAULT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcfg         (rcfg),
      .dec_in_valid (dec_in_valid),
      .dec_in       (dec_in),
      .dec_in_tag   (dec_in_tag),
      .dec_out_valid(dec_out_valid),
      .dec_out      (dec_out),
      .dec_out_tag  (dec_out_tag),
      .dec_out_ce   (dec_out_ce),
      .dec_out_ue   (dec_out_ue),
      .enc_data     (enc_data),
      .enc_poison   (enc_poison),
      .enc_check    (enc_check),
      .rmw_err      (rmw_err),
      .phy_err      (phy_err),
      .par_ca       (par_ca),
      .par_wd       (par_wd),
      .par_rd       (par_rd),
      .log          (log),
      .irq_event    (irq_event)
  );

  always #(CYCLE / 2) clk = ~clk;

  int errors = 0;
  int checks = 0;
  job_t pending[NUM_PC];
  job_t next_job[NUM_PC];

  // expected totals, compared with the logs once the pipeline is empty
  int ce_words = 0;
  int ue_words = 0;
  logic ce_logged = 1'b0;
  logic ue_logged = 1'b0;
  thb_err_addr_t ce_last;
  thb_err_addr_t ue_last;
  int ce_cycles = 0;
  int ue_cycles = 0;
  int ce_pulses = 0;
  int ue_pulses = 0;
  int rmw_pulses = 0;
  int phy_pulses = 0;
  int par_pulses[3] = '{0, 0, 0};

  function automatic logic [WORD_WIDTH-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [ATOM_WIDTH-1:0] random_atom_data();
    logic [ATOM_WIDTH-1:0] value;
    for (int k = 0; k < CODEWORDS_PER_ATOM; k++) value[WORD_WIDTH*k+:WORD_WIDTH] = random_word();
    return value;
  endfunction

  function automatic thb_dec_tag_t random_tag();
    thb_dec_tag_t tag;
    tag = '0;
    tag.col_tag = thb_col_tag_t'($urandom());
    tag.col_tag.rmw = 1'b0;
    tag.bank = MAX_BANK_WIDTH'($urandom_range(THB_CFG_DEFAULT.NUM_BANKS - 1));
    tag.row = MAX_ROW_WIDTH'($urandom_range(2 ** THB_CFG_DEFAULT.ROW_WIDTH - 1));
    tag.col = ATOM_COL_WIDTH'($urandom());
    return tag;
  endfunction

  // bit 0..63 is data, 64..71 is the check byte of codeword k
  function automatic void flip(inout thb_atom_t atom, input int k, input int position);
    if (position < WORD_WIDTH) atom.data[WORD_WIDTH*k+position] = ~atom.data[WORD_WIDTH*k+position];
    else
      atom.check[CHECK_WIDTH*k+position-WORD_WIDTH] = ~atom.check[CHECK_WIDTH*k+position-WORD_WIDTH];
  endfunction

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $error("%0t %s", $time, what);
  endfunction

  // encoder, combinational
  task automatic encode(input int p, input logic [ATOM_WIDTH-1:0] data,
                        input codeword_mask_t poison, output logic [ATOM_CHECK_WIDTH-1:0] check);
    enc_data[p]   = data;
    enc_poison[p] = poison;
    #1;
    check = enc_check[p];
    if ($isunknown(check)) fail($sformatf("pc%0d encoder gives unknown check bits", p));
  endtask

  // encode, then flip up to two bits of each codeword
  task automatic make_job(input int p, input logic [ATOM_WIDTH-1:0] data,
                          input codeword_mask_t poison, input int flip_count[CODEWORDS_PER_ATOM],
                          input int flip_first[CODEWORDS_PER_ATOM],
                          input int flip_second[CODEWORDS_PER_ATOM], output job_t job);
    logic [ATOM_CHECK_WIDTH-1:0] check;
    encode(p, data, poison, check);
    job.active = 1'b1;
    job.atom.data = data;
    job.atom.check = check;
    job.tag = random_tag();
    job.expect_ce = '0;
    job.expect_ue = '0;
    for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
      if (flip_count[k] >= 1) flip(job.atom, k, flip_first[k]);
      if (flip_count[k] >= 2) flip(job.atom, k, flip_second[k]);
    end
    job.expect_data = data;
    if (!rcfg.ecc_enable) begin
      job.expect_data = job.atom.data;
      return;
    end
    for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
      if (poison[k] || flip_count[k] == 2) begin
        job.expect_ue[k] = 1'b1;
        job.expect_data[WORD_WIDTH*k+:WORD_WIDTH] = job.atom.data[WORD_WIDTH*k+:WORD_WIDTH];
      end else if (flip_count[k] == 1) begin
        job.expect_ce[k] = 1'b1;
      end
    end
  endtask

  task automatic make_bypass_job(input int p, output job_t job);
    job.active = 1'b1;
    job.atom.data = random_atom_data();
    job.atom.check = {$urandom()};
    job.tag = random_tag();
    job.expect_data = job.atom.data;
    job.expect_ce = '0;
    job.expect_ue = '0;
  endtask

  // output check of the job sent one cycle earlier
  task automatic check_outputs();
    for (int p = 0; p < NUM_PC; p++) begin
      checks++;
      if (dec_out_valid[p] !== pending[p].active) begin
        fail($sformatf("pc%0d dec_out_valid %b, expected %b", p, dec_out_valid[p], pending[p].active
             ));
      end else if (pending[p].active) begin
        if (dec_out[p].data !== pending[p].expect_data)
          fail($sformatf(
               "pc%0d data %h, expected %h (ce %b ue %b expected)",
               p,
               dec_out[p].data,
               pending[p].expect_data,
               pending[p].expect_ce,
               pending[p].expect_ue
               ));
        if (dec_out_ce[p] !== pending[p].expect_ce)
          fail($sformatf("pc%0d ce %b, expected %b", p, dec_out_ce[p], pending[p].expect_ce));
        if (dec_out_ue[p] !== pending[p].expect_ue)
          fail($sformatf("pc%0d ue %b, expected %b", p, dec_out_ue[p], pending[p].expect_ue));
        if (dec_out_tag[p] !== pending[p].tag)
          fail($sformatf("pc%0d tag %h, expected %h", p, dec_out_tag[p], pending[p].tag));
      end
    end
  endtask

  // one cycle, checking the previous outputs and driving the next jobs
  task automatic step();
    logic any_ce;
    logic any_ue;
    @(negedge clk);
    check_outputs();
    any_ce = 1'b0;
    any_ue = 1'b0;
    for (int p = 0; p < NUM_PC; p++) begin
      if (pending[p].active && rcfg.ecc_enable && !pending[p].tag.col_tag.rmw) begin
        ce_words += $countones(pending[p].expect_ce);
        ue_words += $countones(pending[p].expect_ue);
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          if (pending[p].expect_ce[k]) begin
            any_ce  = 1'b1;
            ce_last = error_address(p, pending[p].tag, k);
          end
          if (pending[p].expect_ue[k]) begin
            any_ue  = 1'b1;
            ue_last = error_address(p, pending[p].tag, k);
          end
        end
      end
    end
    ce_logged |= any_ce;
    ue_logged |= any_ue;
    if (any_ce) ce_cycles++;
    if (any_ue) ue_cycles++;
    for (int p = 0; p < NUM_PC; p++) begin
      pending[p] = next_job[p];
      dec_in_valid[p] = next_job[p].active;
      dec_in[p] = next_job[p].active ? next_job[p].atom : thb_atom_t'({$urandom(), $urandom()});
      dec_in_tag[p] = next_job[p].tag;
      next_job[p].active = 1'b0;
    end
  endtask

  task automatic drain();
    repeat (4) step();
  endtask

  // interrupt pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_event.ce === 1'b1) ce_pulses++;
      if (irq_event.ue === 1'b1) ue_pulses++;
      if (irq_event.rmw_ue === 1'b1) rmw_pulses++;
      if (irq_event.phy_err === 1'b1) phy_pulses++;
      if (irq_event.par_ca === 1'b1) par_pulses[0]++;
      if (irq_event.par_wd === 1'b1) par_pulses[1]++;
      if (irq_event.par_rd === 1'b1) par_pulses[2]++;
    end
  end

  function automatic thb_err_addr_t error_address(input int p, input thb_dec_tag_t tag,
                                                  input int k);
    thb_err_addr_t address;
    address.pc = p[0];
    address.bank = tag.bank;
    address.row = tag.row;
    address.col = tag.col;
    address.codeword = k[1:0];
    return address;
  endfunction

  function automatic int saturated(input int count);
    return count > (2 ** LOG_COUNT_WIDTH) - 1 ? (2 ** LOG_COUNT_WIDTH) - 1 : count;
  endfunction

  task automatic check_logs(input string phase);
    if (log.ce_count !== LOG_COUNT_WIDTH'(saturated(ce_words)))
      fail($sformatf("%s: ce_count %0d, expected %0d", phase, log.ce_count, saturated(ce_words)));
    if (log.ue_count !== LOG_COUNT_WIDTH'(saturated(ue_words)))
      fail($sformatf("%s: ue_count %0d, expected %0d", phase, log.ue_count, saturated(ue_words)));
    if (ce_logged && log.ce_addr !== ce_last)
      fail($sformatf("%s: ce_addr %p, expected %p", phase, log.ce_addr, ce_last));
    if (ue_logged && log.ue_addr !== ue_last)
      fail($sformatf("%s: ue_addr %p, expected %p", phase, log.ue_addr, ue_last));
    if (ce_pulses != ce_cycles)
      fail($sformatf("%s: %0d ce interrupt pulses, expected %0d", phase, ce_pulses, ce_cycles));
    if (ue_pulses != ue_cycles)
      fail($sformatf("%s: %0d ue interrupt pulses, expected %0d", phase, ue_pulses, ue_cycles));
  endtask

  // phases
  task automatic run_clean(input int count);
    int none[CODEWORDS_PER_ATOM] = '{0, 0, 0, 0};
    for (int n = 0; n < count; n++) begin
      for (int p = 0; p < NUM_PC; p++)
      make_job(p, random_atom_data(), '0, none, none, none, next_job[p]);
      step();
    end
  endtask

  // every position of every codeword, one flip per codeword
  task automatic run_single();
    int count[CODEWORDS_PER_ATOM] = '{1, 1, 1, 1};
    int position[CODEWORDS_PER_ATOM];
    for (int w = 0; w < SINGLE_WORDS; w++) begin
      logic [ATOM_WIDTH-1:0] data[NUM_PC];
      for (int p = 0; p < NUM_PC; p++) data[p] = random_atom_data();
      if (w == 0) data[0] = '0;
      if (w == 1) data[0] = '1;
      for (int i = 0; i < CODEWORD_WIDTH; i++) begin
        for (int p = 0; p < NUM_PC; p++) begin
          // codeword k gets position i + 18k so that lanes do not share a position
          for (int k = 0; k < CODEWORDS_PER_ATOM; k++)
          position[k] = (i + 18 * k + p * 5) % CODEWORD_WIDTH;
          make_job(p, data[p], '0, count, position, position, next_job[p]);
        end
        step();
      end
    end
  endtask

  // every pair of positions for a few words, then a random sample
  task automatic run_pairs();
    int count [CODEWORDS_PER_ATOM] = '{2, 2, 2, 2};
    int first [CODEWORDS_PER_ATOM];
    int second[CODEWORDS_PER_ATOM];
    for (int w = 0; w < PAIR_WORDS; w++) begin
      logic [ATOM_WIDTH-1:0] data[NUM_PC];
      for (int p = 0; p < NUM_PC; p++) data[p] = random_atom_data();
      for (int i = 0; i < CODEWORD_WIDTH; i++) begin
        for (int j = i + 1; j < CODEWORD_WIDTH; j++) begin
          for (int p = 0; p < NUM_PC; p++) begin
            for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
              first[k]  = (i + 7 * k) % CODEWORD_WIDTH;
              second[k] = (j + 7 * k) % CODEWORD_WIDTH;
            end
            make_job(p, data[p], '0, count, first, second, next_job[p]);
          end
          step();
        end
      end
    end
    for (int n = 0; n < PAIR_SAMPLES; n++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          first[k] = $urandom_range(CODEWORD_WIDTH - 1);
          do second[k] = $urandom_range(CODEWORD_WIDTH - 1); while (second[k] == first[k]);
        end
        make_job(p, random_atom_data(), '0, count, first, second, next_job[p]);
      end
      step();
    end
  endtask

  task automatic run_poison();
    int none[CODEWORDS_PER_ATOM] = '{0, 0, 0, 0};
    for (int mask = 1; mask < 2 ** CODEWORDS_PER_ATOM; mask++) begin
      for (int n = 0; n < 8; n++) begin
        for (int p = 0; p < NUM_PC; p++) begin
          make_job(p, random_atom_data(), codeword_mask_t'(mask), none, none, none, next_job[p]);
        end
        step();
      end
    end
  endtask

  // codewords mixed: clean, one flip, two flips or poisoned, with idle gaps
  task automatic run_mixed();
    run_mixed_for(MIXED_ATOMS);
  endtask

  task automatic run_mixed_for(input int atoms);
    int count[CODEWORDS_PER_ATOM];
    int first[CODEWORDS_PER_ATOM];
    int second[CODEWORDS_PER_ATOM];
    codeword_mask_t poison;
    for (int n = 0; n < atoms; n++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        if (n > 0 && $urandom_range(3) == 0) continue;
        poison = '0;
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          count[k] = $urandom_range(3);
          first[k] = $urandom_range(CODEWORD_WIDTH - 1);
          do second[k] = $urandom_range(CODEWORD_WIDTH - 1); while (second[k] == first[k]);
          if (count[k] == 3) begin
            count[k]  = 0;
            poison[k] = 1'b1;
          end
        end
        make_job(p, random_atom_data(), poison, count, first, second, next_job[p]);
      end
      step();
    end
  endtask

  // one code for every lane and both pseudo-channels
  task automatic run_lanes();
    logic [ATOM_CHECK_WIDTH-1:0] check[NUM_PC];
    logic [WORD_WIDTH-1:0] word;
    for (int n = 0; n < 200; n++) begin
      word = random_word();
      for (int p = 0; p < NUM_PC; p++) encode(p, {CODEWORDS_PER_ATOM{word}}, '0, check[p]);
      for (int p = 0; p < NUM_PC; p++) begin
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          if (check[p][CHECK_WIDTH*k+:CHECK_WIDTH] !== check[0][CHECK_WIDTH-1:0])
            fail($sformatf(
                 "pc%0d codeword %0d: check %h for word %h, codeword 0 of pc0 has %h",
                 p,
                 k,
                 check[p][CHECK_WIDTH*k+:CHECK_WIDTH],
                 word,
                 check[0][CHECK_WIDTH-1:0]
                 ));
        end
      end
    end
  endtask

  task automatic run_bypass();
    for (int n = 0; n < BYPASS_ATOMS; n++) begin
      for (int p = 0; p < NUM_PC; p++) if ($urandom_range(4) != 0) make_bypass_job(p, next_job[p]);
      step();
    end
  endtask

  // single events, so that the address of every one is checked
  task automatic run_lone();
    int count [CODEWORDS_PER_ATOM];
    int first [CODEWORDS_PER_ATOM];
    int second[CODEWORDS_PER_ATOM];
    for (int n = 0; n < 200; n++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        if (n % 3 != 2 && n % 2 != p) continue;
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          count[k]  = $urandom_range(4) > 2 ? $urandom_range(1, 2) : 0;
          first[k]  = $urandom_range(WORD_WIDTH - 1);
          second[k] = WORD_WIDTH + $urandom_range(CHECK_WIDTH - 1);
        end
        make_job(p, random_atom_data(), '0, count, first, second, next_job[p]);
      end
      step();
      drain();
      check_logs($sformatf("lone event %0d", n));
    end
  endtask

  // reads of a read-modify-write decode as usual but are not counted
  task automatic run_rmw();
    codeword_mask_t poison;
    int count[CODEWORDS_PER_ATOM];
    int first[CODEWORDS_PER_ATOM];
    int second[CODEWORDS_PER_ATOM];
    for (int n = 0; n < 2000; n++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          count[k] = $urandom_range(2);
          first[k] = $urandom_range(CODEWORD_WIDTH - 1);
          do second[k] = $urandom_range(CODEWORD_WIDTH - 1); while (second[k] == first[k]);
        end
        poison = $urandom_range(3) == 0 ? codeword_mask_t'($urandom()) : '0;
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) if (poison[k]) count[k] = 0;
        make_job(p, random_atom_data(), poison, count, first, second, next_job[p]);
        next_job[p].tag.col_tag.rmw = $urandom_range(3) != 0;
      end
      step();
    end
  endtask

  // every codeword of both pseudo-channels in error, past the counter range
  task automatic run_saturate(input logic ue);
    int count [CODEWORDS_PER_ATOM];
    int first [CODEWORDS_PER_ATOM];
    int second[CODEWORDS_PER_ATOM];
    for (int k = 0; k < CODEWORDS_PER_ATOM; k++) count[k] = ue ? 2 : 1;
    for (int n = 0; n < (2 ** LOG_COUNT_WIDTH) / (NUM_PC * CODEWORDS_PER_ATOM) + 10; n++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        for (int k = 0; k < CODEWORDS_PER_ATOM; k++) begin
          first[k]  = $urandom_range(WORD_WIDTH - 1);
          second[k] = WORD_WIDTH + $urandom_range(CHECK_WIDTH - 1);
        end
        make_job(p, random_atom_data(), '0, count, first, second, next_job[p]);
      end
      step();
    end
  endtask

  // rmw, phy and parity reports
  int cycles_since_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) cycles_since_reset <= 0;
    else cycles_since_reset <= cycles_since_reset + 1;
  end

  task automatic run_reports();
    thb_err_addr_t address;
    thb_err_addr_t rmw_last;
    int rmw_sent = 0;
    int rmw_cycles = 0;
    int phy_sent = 0;
    int phy_cycles = 0;
    logic [NUM_PC-1:0] phy_seen = '0;
    int par_sent[3] = '{0, 0, 0};
    int par_cycles[3] = '{0, 0, 0};
    logic first_taken = 1'b0;
    logic [1:0] first_kind;
    logic [NUM_PC-1:0] first_pc;
    int first_cycle;
    int rmw_base = rmw_pulses;
    int phy_base = phy_pulses;
    int par_base[3];
    logic [NUM_PC-1:0] report[3];
    par_base = par_pulses;

    for (int n = 0; n < 60; n++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PC; p++) begin
        rmw_err[p] = '0;
        if (n % 3 == p || n % 3 == 2) begin
          address = thb_err_addr_t'($urandom());
          address.pc = p[0];
          rmw_err[p].valid = 1'b1;
          rmw_err[p].addr = address;
          rmw_last = address;
          rmw_sent++;
        end
      end
      rmw_cycles++;
      @(negedge clk);
      rmw_err = '0;
      repeat (3) @(negedge clk);
      if (log.rmw_ue_addr !== rmw_last)
        fail($sformatf("rmw_ue_addr %p, expected %p", log.rmw_ue_addr, rmw_last));
    end

    for (int n = 0; n < 30; n++) begin
      @(negedge clk);
      phy_err = NUM_PC'($urandom_range(1, 2 ** NUM_PC - 1));
      if (n == 0) phy_err = 2'b10;
      phy_sent += $countones(phy_err);
      phy_seen |= phy_err;
      phy_cycles++;
      @(negedge clk);
      phy_err = '0;
      repeat (3) @(negedge clk);
      if (log.phy_err_pc !== phy_seen)
        fail($sformatf("phy_err_pc %b, expected %b", log.phy_err_pc, phy_seen));
    end

    for (int n = 0; n < 60; n++) begin
      @(negedge clk);
      for (int kind = 0; kind < 3; kind++) report[kind] = '0;
      report[$urandom_range(2)] = NUM_PC'($urandom_range(1, 2 ** NUM_PC - 1));
      if ($urandom_range(3) == 0)
        report[$urandom_range(2)] |= NUM_PC'($urandom_range(1, 2 ** NUM_PC - 1));
      par_ca = report[0];
      par_wd = report[1];
      par_rd = report[2];
      for (int kind = 0; kind < 3; kind++) begin
        par_sent[kind] += $countones(report[kind]);
        if (report[kind] != '0) par_cycles[kind]++;
      end
      if (!first_taken) begin
        first_taken = 1'b1;
        first_cycle = cycles_since_reset;
        for (int kind = 2; kind >= 0; kind--) begin
          if (report[kind] != '0) begin
            first_kind = 2'(kind + 1);
            first_pc   = report[kind];
          end
        end
      end
      @(negedge clk);
      par_ca = '0;
      par_wd = '0;
      par_rd = '0;
      repeat (2) @(negedge clk);
      if (log.par_first_valid !== 1'b1 || log.par_first_kind !== first_kind || log.par_first_pc !== first_pc)
        fail($sformatf(
             "parity capture valid %b kind %0d pc %b, expected 1, %0d, %b",
             log.par_first_valid,
             log.par_first_kind,
             log.par_first_pc,
             first_kind,
             first_pc
             ));
      // the stamp may count the release cycle as 0 or 1, so both are accepted
      if (log.par_first_stamp !== STAMP_WIDTH'(first_cycle) &&
          log.par_first_stamp !== STAMP_WIDTH'(first_cycle + 1))
        fail($sformatf(
             "parity stamp %0d, expected %0d or %0d",
             log.par_first_stamp,
             first_cycle,
             first_cycle + 1
             ));
    end

    repeat (4) @(negedge clk);
    if (log.rmw_ue_count !== LOG_COUNT_WIDTH'(saturated(rmw_sent)))
      fail($sformatf("rmw_ue_count %0d, expected %0d", log.rmw_ue_count, rmw_sent));
    if (rmw_pulses - rmw_base != rmw_cycles)
      fail($sformatf("%0d rmw_ue interrupt pulses, expected %0d", rmw_pulses - rmw_base, rmw_cycles
           ));
    if (log.phy_err_count !== LOG_COUNT_WIDTH'(saturated(phy_sent)))
      fail($sformatf("phy_err_count %0d, expected %0d", log.phy_err_count, phy_sent));
    if (phy_pulses - phy_base != phy_cycles)
      fail($sformatf("%0d phy_err interrupt pulses, expected %0d", phy_pulses - phy_base, phy_cycles
           ));
    for (int kind = 0; kind < 3; kind++) begin
      logic [LOG_COUNT_WIDTH-1:0] seen;
      seen = kind == 0 ? log.par_ca_count : kind == 1 ? log.par_wd_count : log.par_rd_count;
      if (seen !== LOG_COUNT_WIDTH'(par_sent[kind]))
        fail($sformatf("parity kind %0d count %0d, expected %0d", kind + 1, seen, par_sent[kind]));
      if (par_pulses[kind] - par_base[kind] != par_cycles[kind])
        fail($sformatf(
             "parity kind %0d: %0d interrupt pulses, expected %0d",
             kind + 1,
             par_pulses[kind] - par_base[kind],
             par_cycles[kind]
             ));
    end
  endtask

  // reset at any point of a cycle, with error traffic offered throughout. The release comes just
  // after a rising edge, so the caller's next atom goes in the first cycle.
  task automatic reset_dut(input logic ecc_enable);
    case ($urandom_range(
        3
    ))
      0: #1;
      1: #3;
      2: #6;
      default: #8;
    endcase
    rst_n = 1'b0;
    rcfg = '0;
    rcfg.ecc_enable = ecc_enable;
    enc_data = '0;
    enc_poison = '0;
    for (int p = 0; p < NUM_PC; p++) begin
      pending[p].active  = 1'b0;
      next_job[p].active = 1'b0;
    end
    ce_words  = 0;
    ue_words  = 0;
    ce_logged = 1'b0;
    ue_logged = 1'b0;
    ce_cycles = 0;
    ue_cycles = 0;

    repeat (3) begin
      @(negedge clk);
      dec_in_valid = '1;
      for (int p = 0; p < NUM_PC; p++) begin
        dec_in[p] = thb_atom_t'({$urandom(), $urandom(), $urandom()});
        dec_in_tag[p] = random_tag();
      end
      rmw_err = '1;
      phy_err = '1;
      par_ca  = '1;
      par_wd  = '1;
      par_rd  = '1;
      if (dec_out_valid !== '0) fail($sformatf("dec_out_valid %b in reset", dec_out_valid));
      if (irq_event !== '0) fail($sformatf("irq_event %b in reset", irq_event));
    end

    @(negedge clk);
    dec_in_valid = '0;
    rmw_err = '0;
    phy_err = '0;
    par_ca = '0;
    par_wd = '0;
    par_rd = '0;
    if (log !== '0) fail($sformatf("logs %p not cleared by reset", log));
    @(posedge clk);
    ce_pulses  = 0;
    ue_pulses  = 0;
    rmw_pulses = 0;
    phy_pulses = 0;
    par_pulses = '{0, 0, 0};
    #1;
    rst_n = 1'b1;
  endtask

  // reset in the middle of error traffic, then an atom in the first cycle
  task automatic run_reset_traffic();
    for (int n = 0; n < 20; n++) begin
      run_mixed_for($urandom_range(3, 40));
      reset_dut(1'b1);
      run_mixed_for($urandom_range(1, 5));
      drain();
      check_logs($sformatf("reset under traffic %0d", n));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    reset_dut(1'b1);

    run_lanes();
    run_clean(500);
    drain();
    check_logs("clean");

    run_single();
    drain();
    check_logs("single");

    run_pairs();
    drain();
    check_logs("pairs");

    run_poison();
    drain();
    check_logs("poison");

    run_mixed();
    drain();
    check_logs("mixed");

    run_lone();
    check_logs("lone");

    run_rmw();
    drain();
    check_logs("rmw");

    run_reset_traffic();

    reset_dut(1'b1);
    run_reports();

    reset_dut(1'b0);
    run_bypass();
    run_mixed();
    drain();
    check_logs("bypass");

    reset_dut(1'b1);
    run_saturate(1'b0);
    run_saturate(1'b1);
    drain();
    check_logs("saturation");

    $display("%0d output checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    #(CYCLE * 2_000_000);
    $error("TEST FAILED: timeout");
    $finish;
  end

endmodule
