// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
module tb_phy
  import thb_pkg::*;
  import tb_pkg::*;
(
    input  logic         clk,
    input  thb_phy_req_t phy_req,
    output thb_phy_rsp_t phy_rsp
);

  typedef struct {
    longint unsigned key;
    int word;
  } pending_write_t;

  typedef struct {
    bit [SLOT_DATA_WIDTH-1:0] data;
    bit [SLOT_DM_WIDTH-1:0]   dm;
  } pending_read_t;

  longint unsigned count = 0;
  int open_row[NUM_PC][BANK_LIMIT];
  pending_write_t write_slots[longint unsigned];
  pending_read_t read_slots[longint unsigned];

  function automatic longint unsigned slot_key(longint unsigned slot, int pc);
    return slot * NUM_PC + longint'(pc);
  endfunction

  initial phy_rsp = '0;

  always @(posedge clk) begin
    longint unsigned sampled;
    thb_phy_rsp_t next;
    sampled = count;
    count++;

    // device reset loses contents and every burst in flight
    if (!phy_req.dram_rst_n) begin
      device.clear();
      write_slots.delete();
      read_slots.delete();
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        longint unsigned slot;
        thb_row_slot_t   row_cmd;
        thb_col_slot_t   col_cmd;
        slot = 2 * sampled + longint'(s);
        row_cmd = phy_req.row[s];
        col_cmd = phy_req.col[s];

        // write data lands before the commands of the same slot
        for (int pc = 0; pc < NUM_PC; pc++) begin
          thb_slot_data_t word;
          word = phy_req.wdata[pc][s];
          if (write_slots.exists(slot_key(slot, pc))) begin
            pending_write_t target;
            target = write_slots[slot_key(slot, pc)];
            write_slots.delete(slot_key(slot, pc));
            if (!word.valid)
              fail_check($sformatf("slot %0d PC%0d: no write data at WL for a WR", slot, pc));
            else begin
              device.write_word(target.key, target.word, word.data, word.dm, ecc_mode);
            end
          end else if (word.valid) begin
            fail_check($sformatf("slot %0d PC%0d: write data valid with no WR due", slot, pc));
          end
        end

        // the device needs only the row of each ACT to place column commands
        if (row_cmd.cmd == ROW_ACT) open_row[row_cmd.pc][row_cmd.bank] = int'(row_cmd.row);

        // column commands
        if (col_cmd.cmd inside {COL_RD, COL_RDA, COL_WR, COL_WRA}) begin
          int pc;
          int bank;
          longint unsigned key;
          pc   = int'(col_cmd.pc);
          bank = int'(col_cmd.bank);
          key  = atom_key(col_cmd.pc, bank, open_row[pc][bank], int'(col_cmd.col));
          if (col_cmd.cmd inside {COL_RD, COL_RDA}) begin
            tb_atom_t atom;
            pending_read_t word;
            atom = device.read_atom(key);
            for (int w = 0; w < 2; w++) begin
              word.data = atom.data[w*SLOT_DATA_WIDTH+:SLOT_DATA_WIDTH];
              word.dm = ecc_mode ? atom.dm[w*SLOT_DM_WIDTH+:SLOT_DM_WIDTH] : '0;
              read_slots[slot_key(slot+longint'(timing.rl+w), pc)] = word;
            end
          end else begin
            pending_write_t target;
            target.key = key;
            for (int w = 0; w < 2; w++) begin
              target.word = w;
              if (write_slots.exists(slot_key(slot + longint'(timing.wl + w), pc)))
                fail_check($sformatf("slot %0d PC%0d: write data bursts collide", slot, pc));
              write_slots[slot_key(slot+longint'(timing.wl+w), pc)] = target;
            end
          end
        end
      end
    end

    // response for the cycle that starts now
    next = '0;
    next.ready = phy_ready_level;
    next.temp = temp_level;
    next.cattrip = cattrip_level;
    if (cattrip_level && cattrip_first_cycle < 0) cattrip_first_cycle = longint'(count);
    next.par_ca = par_ca_pulse;
    next.par_wd = par_wd_pulse;
    next.par_rd = par_rd_pulse;
    if ((par_ca_pulse | par_wd_pulse | par_rd_pulse) != '0 && parity_first_cycle < 0)
      parity_first_cycle = longint'(count);
    par_ca_pulse = '0;
    par_wd_pulse = '0;
    par_rd_pulse = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        longint unsigned key;
        key = slot_key(2 * count + longint'(s), pc);
        if (read_slots.exists(key)) begin
          next.rdata[pc][s].valid = 1'b1;
          next.rdata[pc][s].data = read_slots[key].data;
          next.rdata[pc][s].dm = read_slots[key].dm;
          read_slots.delete(key);
        end
      end
    end

    // read data with no read behind it
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (stray_read_pulse[pc] && !next.rdata[pc][0].valid && !next.rdata[pc][1].valid) begin
        next.rdata[pc][0].valid = 1'b1;
        next.rdata[pc][0].data = {4{32'hDEAD_BEEF}};
        next.rdata[pc][1].valid = 1'b1;
        next.rdata[pc][1].data = {4{32'hFEED_F00D}};
        stray_read_pulse[pc] = 1'b0;
      end
    end
    phy_rsp <= next;
  end

endmodule
