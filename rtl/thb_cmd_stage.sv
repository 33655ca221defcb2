module thb_cmd_stage
  import thb_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       ecc_enable,
    input  logic           [      TIMING_WIDTH-1:0]                    wl,
    input  logic                                                       load_valid,
    input  logic           [   STAGE_IDX_WIDTH-1:0]                    load_stage,
    input  logic           [     WDB_IDX_WIDTH-1:0]                    load_wdb,
    input  logic           [    ATOMS_PER_LINE-1:0]                    load_atoms,
    input  logic           [    ATOMS_PER_LINE-1:0]                    load_merge,
    output logic           [     STAGES_PER_PC-1:0]                    idle,
    output logic           [     STAGES_PER_PC-1:0]                    ready,
    output logic           [     STAGES_PER_PC-1:0]                    fetch_request,
    output logic           [     STAGES_PER_PC-1:0][WDB_IDX_WIDTH-1:0] fetch_slot,
    input  logic           [     STAGES_PER_PC-1:0]                    fetch_take,
    input  logic                                                       fill_valid,
    input  logic           [   STAGE_IDX_WIDTH-1:0]                    fill_stage,
    input  thb_wdb_line_t                                              fill_line,
    input  logic                                                       merge_valid,
    input  logic           [   STAGE_IDX_WIDTH-1:0]                    merge_stage,
    input  logic                                                       merge_atom,
    input  logic           [        ATOM_WIDTH-1:0]                    merge_data,
    input  logic           [CODEWORDS_PER_ATOM-1:0]                    merge_ue,
    output logic           [        ATOM_WIDTH-1:0]                    enc_data,
    output logic           [CODEWORDS_PER_ATOM-1:0]                    enc_poison,
    input  logic           [  ATOM_CHECK_WIDTH-1:0]                    enc_check,
    input  logic                                                       wr_issue,
    input  logic                                                       wr_slot,
    input  logic           [   STAGE_IDX_WIDTH-1:0]                    wr_stage,
    input  logic                                                       wr_atom,
    input  logic                                                       wr_last,
    output thb_slot_data_t [         NUM_SLOTS-1:0]                    wdata_next,
    output logic           [     STAGES_PER_PC-1:0]                    release_pending,
    output logic           [     STAGES_PER_PC-1:0][WDB_IDX_WIDTH-1:0] release_slot,
    input  logic           [     STAGES_PER_PC-1:0]                    release_take,
    output logic                                                       busy
);

  localparam int unsigned ATOM_BYTES = ATOM_WIDTH / 8;
  localparam int unsigned CW_BYTES = ATOM_BYTES / CODEWORDS_PER_ATOM;
  localparam int unsigned SEND_DEPTH = ATOMS_PER_LINE << STAGE_IDX_WIDTH;
  localparam int unsigned SEND_IDX_WIDTH = $clog2(SEND_DEPTH);
  localparam int unsigned SEND_COUNT_WIDTH = SEND_IDX_WIDTH + 1;
  localparam int unsigned WORD_DATA_WIDTH = SLOT_DATA_WIDTH;
  localparam int unsigned WORD_MASK_WIDTH = SLOT_DM_WIDTH;
  localparam int unsigned WORDS_PER_ATOM = ATOM_WIDTH / WORD_DATA_WIDTH;

  typedef logic [ATOMS_PER_LINE-1:0] atom_mask_t;

  // stage state
  logic       [STAGES_PER_PC-1:0]                                             held;
  logic       [STAGES_PER_PC-1:0][ WDB_IDX_WIDTH-1:0]                         wdb;
  atom_mask_t [STAGES_PER_PC-1:0]                                             atoms;
  atom_mask_t [STAGES_PER_PC-1:0]                                             merge_wait;
  atom_mask_t [STAGES_PER_PC-1:0]                                             merged;
  logic       [STAGES_PER_PC-1:0]                                             filled;
  atom_mask_t [STAGES_PER_PC-1:0]                                             encoded;
  logic       [STAGES_PER_PC-1:0]                                             last_issued;
  logic       [STAGES_PER_PC-1:0][ATOMS_PER_LINE-1:0][CODEWORDS_PER_ATOM-1:0] read_ue;
  logic       [STAGES_PER_PC-1:0][ATOMS_PER_LINE-1:0][        ATOM_WIDTH-1:0] data;
  logic       [STAGES_PER_PC-1:0][ATOMS_PER_LINE-1:0][        ATOM_BYTES-1:0] mask;

  // An atom's mask holds its strobes until the atom is encoded and its check bits
  // after that. The strobes are last read by the merge and the poison rule, and both
  // are done before the encode.
  if (ATOM_BYTES != ATOM_CHECK_WIDTH) begin : g_mask_width
    $error("the strobes and the check bits of an atom must share one field");
  end

  // encoder choice, one atom a cycle
  logic                             choice_valid;
  logic       [STAGE_IDX_WIDTH-1:0] choice_stage;
  logic                             choice_atom;
  logic                             stored_valid;
  logic       [STAGE_IDX_WIDTH-1:0] stored_stage;
  logic                             stored_atom;
  atom_mask_t [  STAGES_PER_PC-1:0] stored_select;
  logic                             bypass_valid;
  logic                             bypass_atom;
  logic                             encode_valid;
  logic       [STAGE_IDX_WIDTH-1:0] encode_stage;
  logic                             encode_atom;

  // a full atom is encoded straight from the WDB line as it arrives, which
  // saves a cycle on every write
  always_comb begin
    bypass_valid = 1'b0;
    bypass_atom  = 1'b0;
    for (int k = 0; k < STAGES_PER_PC; k++) begin
      for (int a = ATOMS_PER_LINE - 1; a >= 0; a--) begin
        if (fill_valid && fill_stage == STAGE_IDX_WIDTH'(k) && ecc_enable && atoms[k][a] &&
            !merge_wait[k][a] && !merged[k][a]) begin
          bypass_valid = 1'b1;
          bypass_atom  = 1'(a);
        end
      end
    end
    encode_valid = bypass_valid || stored_valid;
    encode_stage = bypass_valid ? fill_stage : stored_stage;
    encode_atom  = bypass_valid ? bypass_atom : stored_atom;
  end

  // Other atoms are chosen a cycle before their encode to keep the search off the encoder path.
  // The choice skips the atom that is waiting and the one that bypasses in this cycle.
  always_comb begin
    choice_valid = 1'b0;
    choice_stage = '0;
    choice_atom  = 1'b0;
    for (int k = STAGES_PER_PC - 1; k >= 0; k--) begin
      for (int a = ATOMS_PER_LINE - 1; a >= 0; a--) begin
        logic fill_here;
        fill_here = fill_valid && fill_stage == STAGE_IDX_WIDTH'(k);
        if (ecc_enable && held[k] && (filled[k] || fill_here) && atoms[k][a] &&
            !merge_wait[k][a] && !encoded[k][a] && !stored_select[k][a] &&
            !(fill_here && bypass_valid && bypass_atom == 1'(a))) begin
          choice_valid = 1'b1;
          choice_stage = STAGE_IDX_WIDTH'(k);
          choice_atom  = 1'(a);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_valid  <= 1'b0;
      stored_stage  <= '0;
      stored_atom   <= 1'b0;
      stored_select <= '0;
    end else if (!(stored_valid && bypass_valid)) begin
      stored_valid  <= choice_valid;
      stored_stage  <= choice_stage;
      stored_atom   <= choice_atom;
      stored_select <= '0;
      if (choice_valid) begin
        stored_select[choice_stage][choice_atom] <= 1'b1;
      end
    end
  end

  // a codeword that read uncorrectable is poisoned unless the strobes cover it
  always_comb begin
    enc_data   = '0;
    enc_poison = '0;
    for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
      for (int unsigned a = 0; a < ATOMS_PER_LINE; a++) begin
        if (stored_select[k][a]) begin
          enc_data |= data[k][a];
          for (int unsigned word = 0; word < CODEWORDS_PER_ATOM; word++) begin
            enc_poison[word] |= read_ue[k][a][word] && !(&mask[k][a][CW_BYTES*word+:CW_BYTES]);
          end
        end
      end
    end
    if (bypass_valid) begin
      enc_data   = fill_line.data[ATOM_WIDTH*bypass_atom+:ATOM_WIDTH];
      enc_poison = '0;
    end
  end

  // scheduled sends, in issue order
  typedef struct packed {
    logic [TIMING_WIDTH-1:0]    wait_cycles;
    logic                       odd;
    logic                       half_sent;
    logic [STAGE_IDX_WIDTH-1:0] stage;
    logic                       atom;
    logic                       last;
  } send_entry_t;

  send_entry_t [      SEND_DEPTH-1:0] send_queue;
  logic        [  SEND_IDX_WIDTH-1:0] send_head;
  logic        [  SEND_IDX_WIDTH-1:0] send_tail;
  logic        [SEND_COUNT_WIDTH-1:0] send_count;
  send_entry_t                        head;
  // the last flag is read from the head entry only
  /* verilator lint_off UNUSEDSIGNAL */
  send_entry_t                        second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               head_due;
  logic                               second_due;
  logic                               send_pop;
  logic                               head_half;
  logic                               second_half;
  logic        [      TIMING_WIDTH:0] push_offset;

  typedef struct packed {
    logic                       valid;
    logic [STAGE_IDX_WIDTH-1:0] stage;
    logic                       atom;
    logic                       word;
  } word_pick_t;

  word_pick_t [NUM_SLOTS-1:0] pick;

  assign head       = send_queue[send_head];
  assign second     = send_queue[send_head+1'b1];
  assign head_due   = send_count != '0 && head.wait_cycles == '0;
  assign second_due = send_count > SEND_COUNT_WIDTH'(1) && second.wait_cycles == '0;

  // words whose slot number is odd straddle two cycles. When the second word
  // of one atom goes out in slot 0, the next atom may start in slot 1
  always_comb begin
    pick        = '0;
    send_pop    = 1'b0;
    head_half   = 1'b0;
    second_half = 1'b0;
    if (head_due) begin
      if (!head.odd) begin
        pick[0]  = '{valid: 1'b1, stage: head.stage, atom: head.atom, word: 1'b0};
        pick[1]  = '{valid: 1'b1, stage: head.stage, atom: head.atom, word: 1'b1};
        send_pop = 1'b1;
      end else if (!head.half_sent) begin
        pick[1]   = '{valid: 1'b1, stage: head.stage, atom: head.atom, word: 1'b0};
        head_half = 1'b1;
      end else begin
        pick[0]  = '{valid: 1'b1, stage: head.stage, atom: head.atom, word: 1'b1};
        send_pop = 1'b1;
        if (second_due && second.odd && !second.half_sent) begin
          pick[1]     = '{valid: 1'b1, stage: second.stage, atom: second.atom, word: 1'b0};
          second_half = 1'b1;
        end
      end
    end
  end

  // Slot words, an AND-OR over the stages because the stage count need not be a power of two.
  // The terms are ORed without a condition, so that synthesis builds a balanced tree and not a
  // chain of multiplexers.
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      wdata_next[s].valid = pick[s].valid;
      wdata_next[s].data  = '0;
      wdata_next[s].dm    = '0;
      for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
        for (int unsigned a = 0; a < ATOMS_PER_LINE; a++) begin
          for (int unsigned w = 0; w < WORDS_PER_ATOM; w++) begin
            logic hit;
            hit = pick[s].valid && pick[s].stage == STAGE_IDX_WIDTH'(k) && pick[s].atom == 1'(a)
                && pick[s].word == 1'(w);
            wdata_next[s].data |= {WORD_DATA_WIDTH{hit}}
                & data[k][a][WORD_DATA_WIDTH*w+:WORD_DATA_WIDTH];
            wdata_next[s].dm |= {WORD_MASK_WIDTH{hit}}
                & mask[k][a][WORD_MASK_WIDTH*w+:WORD_MASK_WIDTH];
          end
        end
      end
      if (pick[s].valid && !ecc_enable) begin
        wdata_next[s].dm = ~wdata_next[s].dm;
      end
    end
  end

  assign push_offset = {1'b0, wl} + (TIMING_WIDTH + 1)'(wr_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_queue <= '0;
      send_head  <= '0;
      send_tail  <= '0;
      send_count <= '0;
    end else begin
      for (int unsigned e = 0; e < SEND_DEPTH; e++) begin
        if (send_queue[e].wait_cycles != '0) begin
          send_queue[e].wait_cycles <= send_queue[e].wait_cycles - 1'b1;
        end
      end
      if (head_half) begin
        send_queue[send_head].half_sent <= 1'b1;
      end
      if (second_half) begin
        send_queue[send_head+1'b1].half_sent <= 1'b1;
      end
      if (send_pop) begin
        send_head <= send_head + 1'b1;
      end
      if (wr_issue) begin
        send_queue[send_tail] <= '{
            wait_cycles: push_offset[TIMING_WIDTH:1] - 1'b1,
            odd: push_offset[0],
            half_sent: 1'b0,
            stage: wr_stage,
            atom: wr_atom,
            last: wr_last
        };
        send_tail <= send_tail + 1'b1;
      end
      send_count <= send_count + SEND_COUNT_WIDTH'(wr_issue) - SEND_COUNT_WIDTH'(send_pop);
    end
  end

  // stage control
  // A stage stays busy until the WDB port takes its release, because the releases of all stages
  // share one port and a short reuse could otherwise overwrite one that still waits.
  logic [STAGES_PER_PC-1:0] stage_done;

  always_comb begin
    for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
      stage_done[k] = send_pop && head.last && head.stage == STAGE_IDX_WIDTH'(k);
      idle[k] = !held[k] && (!release_pending[k] || release_take[k]);
      ready[k] = held[k] && filled[k] && merge_wait[k] == '0 && !last_issued[k] &&
          (!ecc_enable || (encoded[k] & atoms[k]) == atoms[k]);
    end
  end

  // a load can go to the WDB port in its own cycle
  logic [STAGES_PER_PC-1:0] fetch_wait;

  always_comb begin
    for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
      fetch_request[k] = fetch_wait[k] || (load_valid && load_stage == STAGE_IDX_WIDTH'(k));
      fetch_slot[k]    = fetch_wait[k] ? wdb[k] : load_wdb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held            <= '0;
      wdb             <= '0;
      atoms           <= '0;
      merge_wait      <= '0;
      merged          <= '0;
      filled          <= '0;
      encoded         <= '0;
      last_issued     <= '0;
      read_ue         <= '0;
      fetch_wait      <= '0;
      release_pending <= '0;
      release_slot    <= '0;
    end else begin
      for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
        if (fetch_take[k]) begin
          fetch_wait[k] <= 1'b0;
        end
        if (release_take[k]) begin
          release_pending[k] <= 1'b0;
        end
        if (fill_valid && fill_stage == STAGE_IDX_WIDTH'(k)) begin
          filled[k] <= 1'b1;
        end
        if (merge_valid && merge_stage == STAGE_IDX_WIDTH'(k)) begin
          merge_wait[k][merge_atom] <= 1'b0;
          merged[k][merge_atom]     <= 1'b1;
          read_ue[k][merge_atom]    <= merge_ue;
        end
        if (encode_valid && encode_stage == STAGE_IDX_WIDTH'(k)) begin
          encoded[k][encode_atom] <= 1'b1;
        end
        if (wr_issue && wr_last && wr_stage == STAGE_IDX_WIDTH'(k)) begin
          last_issued[k] <= 1'b1;
        end
        if (stage_done[k]) begin
          held[k]            <= 1'b0;
          release_pending[k] <= 1'b1;
          release_slot[k]    <= wdb[k];
        end
        if (load_valid && load_stage == STAGE_IDX_WIDTH'(k)) begin
          held[k]        <= 1'b1;
          fetch_wait[k]  <= !fetch_take[k];
          wdb[k]         <= load_wdb;
          atoms[k]       <= load_atoms;
          merge_wait[k]  <= load_merge & load_atoms;
          merged[k]      <= '0;
          filled[k]      <= 1'b0;
          encoded[k]     <= '0;
          last_issued[k] <= 1'b0;
          read_ue[k]     <= '0;
        end
      end
    end
  end

  // the RMW read and the WDB line may arrive in either order. Read data fills
  // the bytes that the strobes leave open, and strobed bytes of the line win
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
      for (int unsigned a = 0; a < ATOMS_PER_LINE; a++) begin
        logic merge_now;
        logic fill_now;
        merge_now = merge_valid && merge_stage == STAGE_IDX_WIDTH'(k) && merge_atom == 1'(a);
        fill_now  = fill_valid && fill_stage == STAGE_IDX_WIDTH'(k);
        for (int unsigned b = 0; b < ATOM_BYTES; b++) begin
          if (merge_now && !(filled[k] && mask[k][a][b])) begin
            data[k][a][8*b+:8] <= merge_data[8*b+:8];
          end
          if (fill_now && (fill_line.strb[ATOM_BYTES*a+b] || !(merged[k][a] || merge_now))) begin
            data[k][a][8*b+:8] <= fill_line.data[ATOM_WIDTH*a+8*b+:8];
          end
        end
        if (fill_now) begin
          mask[k][a] <= fill_line.strb[ATOM_BYTES*a+:ATOM_BYTES];
        end
        if (encode_valid && encode_stage == STAGE_IDX_WIDTH'(k) && encode_atom == 1'(a)) begin
          mask[k][a] <= enc_check;
        end
      end
    end
  end

  assign busy = |held || |release_pending || send_count != '0;

  // assertions
  a_load_idle_stage :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !held[load_stage]);
  a_fill_held_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> held[fill_stage] && !filled[fill_stage] && !fetch_wait[fill_stage]);
  a_merge_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> held[merge_stage] && merge_wait[merge_stage][merge_atom]);
  a_write_from_ready_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue |-> ready[wr_stage] && atoms[wr_stage][wr_atom]);
  a_send_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue |-> send_count != SEND_COUNT_WIDTH'(SEND_DEPTH) || send_pop);
  a_send_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) send_pop |-> send_count != '0);
  a_release_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_done & release_pending & ~release_take) == '0);
  a_stored_waits_encode :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_valid |-> held[stored_stage] && !encoded[stored_stage][stored_atom] &&
      $onehot(
      stored_select
  ));
  a_send_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_due && !(head.odd && head.half_sent) |-> !second_due);
  a_send_straddle_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_due && head.odd && head.half_sent && second_due |-> second.odd && !second.half_sent);

endmodule
