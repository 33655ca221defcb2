// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
package tb_pkg;

  import thb_pkg::*;

  // AXI encodings and limits used by the bench
  localparam int BANK_LIMIT = 1 << MAX_BANK_WIDTH;
  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // timing set in slots, as programmed into the registers
  typedef struct {
    int rl;
    int wl;
    int trcd;
    int trp;
    int tras;
    int trc;
    int trrd;
    int tfaw;
    int tccd;
    int twtr;
    int trtw;
    int twr;
    int trtp;
    int trrefd;
    int txp;
    int tcke;
    int tmrd;
    int trfc;
    int trfcsb;
    int txs;
    int trefi;
  } tb_timing_t;

  function automatic tb_timing_t reference_timing();
    tb_timing_t t;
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

  // settings shared by the bench components
  tb_timing_t timing = reference_timing();
  bit ecc_mode = 1'b0;
  bit refresh_enable = 1'b0;
  bit refresh_per_bank = 1'b0;
  int refresh_postpone = 8;
  int refresh_pull_in = 8;
  thb_rate_e temp_rate[NUM_TEMP_CODES];
  int num_banks = 16;
  int row_width = 14;
  int reset_hold_cycles = 0;
  int power_up_cycles = 0;
  bit [NUM_MR-1:0] mr_enable = '0;
  bit [MR_OP_WIDTH-1:0] mr_value[NUM_MR];

  // driven onto the PHY response by the device model
  bit phy_ready_level = 1'b1;
  bit [TEMP_WIDTH-1:0] temp_level = 3'd0;
  bit cattrip_level = 1'b0;
  bit [NUM_PC-1:0] par_ca_pulse = '0;
  bit [NUM_PC-1:0] par_wd_pulse = '0;
  bit [NUM_PC-1:0] par_rd_pulse = '0;
  bit [NUM_PC-1:0] stray_read_pulse = '0;
  longint cattrip_first_cycle = -1;
  longint parity_first_cycle = -1;

  // register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_INT_STATUS = 12'h010;
  localparam bit [11:0] REG_INT_ENABLE = 12'h014;
  localparam bit [11:0] REG_TIM0 = 12'h020;
  localparam bit [11:0] REG_TIM1 = 12'h024;
  localparam bit [11:0] REG_TIM2 = 12'h028;
  localparam bit [11:0] REG_TIM3 = 12'h02C;
  localparam bit [11:0] REG_TIM4 = 12'h030;
  localparam bit [11:0] REG_TIM5 = 12'h034;
  localparam bit [11:0] REG_TIM6 = 12'h038;
  localparam bit [11:0] REG_MAP0 = 12'h040;
  localparam bit [11:0] REG_MAP1 = 12'h044;
  localparam bit [11:0] REG_MAP2 = 12'h048;
  localparam bit [11:0] REG_MAP3 = 12'h04C;
  localparam bit [11:0] REG_SCHED0 = 12'h050;
  localparam bit [11:0] REG_SCHED1 = 12'h054;
  localparam bit [11:0] REG_REF_CTRL = 12'h060;
  localparam bit [11:0] REG_TEMP_RATE = 12'h064;
  localparam bit [11:0] REG_PD_IDLE = 12'h070;
  localparam bit [11:0] REG_SR_IDLE = 12'h074;
  localparam bit [11:0] REG_INIT_RESET = 12'h080;
  localparam bit [11:0] REG_INIT_DELAY = 12'h084;
  localparam bit [11:0] REG_MR_EN = 12'h088;
  localparam bit [11:0] REG_MR_VAL0 = 12'h090;
  localparam bit [11:0] REG_CE_COUNT = 12'h0A0;
  localparam bit [11:0] REG_CE_ADDR = 12'h0A4;
  localparam bit [11:0] REG_UE_COUNT = 12'h0A8;
  localparam bit [11:0] REG_UE_ADDR = 12'h0AC;
  localparam bit [11:0] REG_RMW_UE_COUNT = 12'h0B0;
  localparam bit [11:0] REG_RMW_UE_ADDR = 12'h0B4;
  localparam bit [11:0] REG_PAR_CA_COUNT = 12'h0C0;
  localparam bit [11:0] REG_PAR_WD_COUNT = 12'h0C4;
  localparam bit [11:0] REG_PAR_RD_COUNT = 12'h0C8;
  localparam bit [11:0] REG_PAR_FIRST = 12'h0CC;
  localparam bit [11:0] REG_PAR_STAMP = 12'h0D0;
  localparam bit [11:0] REG_PHY_ERR = 12'h0E0;

  // CTRL and STATUS bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_INIT = 1;
  localparam int CTRL_ECC_EN = 2;
  localparam int CTRL_REF_EN = 3;
  localparam int CTRL_PD_EN = 4;
  localparam int CTRL_SR_EN = 5;
  localparam int CTRL_SR_REQ = 6;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_SHUTDOWN = 1;
  localparam int STATUS_SHUT_DONE = 2;

  // interrupt bits, in the order of thb_irq_t
  localparam int IRQ_INIT_DONE = 0;
  localparam int IRQ_CE = 1;
  localparam int IRQ_UE = 2;
  localparam int IRQ_RMW_UE = 3;
  localparam int IRQ_PAR_CA = 4;
  localparam int IRQ_PAR_WD = 5;
  localparam int IRQ_PAR_RD = 6;
  localparam int IRQ_PHY_ERR = 7;
  localparam int IRQ_CATTRIP = 8;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C
  } tb_access_e;

  typedef struct {
    string name;
    bit [11:0] offset;
    tb_access_e access;
    bit locked;
    bit [31:0] reset;
    bit [31:0] mask;
  } tb_reg_t;

  function automatic void add_register(
      ref tb_reg_t table_out[$], input string name, input bit [11:0] offset,
      input tb_access_e access, input bit locked, input bit [31:0] reset, input bit [31:0] mask);
    tb_reg_t entry;
    entry.name   = name;
    entry.offset = offset;
    entry.access = access;
    entry.locked = locked;
    entry.reset  = reset;
    entry.mask   = mask;
    table_out.push_back(entry);
  endfunction

  // every mapped register with its reset value in this build
  function automatic void register_table(ref tb_reg_t table_out[$], input int banks,
                                         input int depth, input int rows, input int ids);
    bit [31:0] config_value;
    config_value = 32'(banks) | (32'(depth) << 8) | (32'(rows) << 16) | (32'(ids) << 24);
    table_out.delete();
    add_register(table_out, "ID", REG_ID, ACCESS_RO, 0, 32'h5448_0100, 32'h0);
    add_register(table_out, "CONFIG", REG_CONFIG, ACCESS_RO, 0, config_value, 32'h0);
    add_register(table_out, "CTRL", REG_CTRL, ACCESS_RW, 0, 32'h0000_0008, 32'h0000_007D);
    add_register(table_out, "STATUS", REG_STATUS, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "INT_STATUS", REG_INT_STATUS, ACCESS_W1C, 0, 32'h0, 32'h0);
    add_register(table_out, "INT_ENABLE", REG_INT_ENABLE, ACCESS_RW, 0, 32'h0, 32'h0000_01FF);
    add_register(table_out, "TIM0", REG_TIM0, ACCESS_RW, 1, 32'h0C0C_0610, 32'hFFFF_FFFF);
    add_register(table_out, "TIM1", REG_TIM1, ACCESS_RW, 1, 32'h1404_281C, 32'hFFFF_FFFF);
    add_register(table_out, "TIM2", REG_TIM2, ACCESS_RW, 1, 32'h0D0E_0602, 32'hFFFF_FFFF);
    add_register(table_out, "TIM3", REG_TIM3, ACCESS_RW, 1, 32'h0507_0704, 32'hFFFF_FFFF);
    add_register(table_out, "TIM4", REG_TIM4, ACCESS_RW, 1, 32'h0132_0008, 32'h03FF_00FF);
    add_register(table_out, "TIM5", REG_TIM5, ACCESS_RW, 1, 32'h0088_012A, 32'h03FF_03FF);
    add_register(table_out, "TIM6", REG_TIM6, ACCESS_RW, 1, 32'h0000_0CF3, 32'h0000_FFFF);
    add_register(table_out, "MAP0", REG_MAP0, ACCESS_RW, 1, (32'(5 + $clog2(banks)) << 8),
                 32'h00F1_1F1F);
    add_register(table_out, "MAP1", REG_MAP1, ACCESS_RW, 1, 32'h0403_0201, 32'h1F1F_1F1F);
    add_register(table_out, "MAP2", REG_MAP2, ACCESS_RW, 1, 32'h0807_0605, 32'h1F1F_1F1F);
    add_register(table_out, "MAP3", REG_MAP3, ACCESS_RW, 1, 32'h0000_0009, 32'h0000_001F);
    add_register(table_out, "SCHED0", REG_SCHED0, ACCESS_RW, 0, 32'h0100_0000, 32'hFFFF_0003);
    add_register(table_out, "SCHED1", REG_SCHED1, ACCESS_RW, 0, 32'h0018_040C, 32'h003F_7F7F);
    add_register(table_out, "REF_CTRL", REG_REF_CTRL, ACCESS_RW, 1, 32'h0004_0800, 32'h000F_0F01);
    add_register(table_out, "TEMP_RATE", REG_TEMP_RATE, ACCESS_RW, 0, 32'h2222_2222, 32'h7777_7777);
    add_register(table_out, "PD_IDLE", REG_PD_IDLE, ACCESS_RW, 0, 32'h0000_0040, 32'h0000_FFFF);
    add_register(table_out, "SR_IDLE", REG_SR_IDLE, ACCESS_RW, 0, 32'h0000_1000, 32'h00FF_FFFF);
    add_register(table_out, "INIT_RESET", REG_INIT_RESET, ACCESS_RW, 1, 32'h0001_4C08,
                 32'h00FF_FFFF);
    add_register(table_out, "INIT_DELAY", REG_INIT_DELAY, ACCESS_RW, 1, 32'h0003_3E14,
                 32'h00FF_FFFF);
    add_register(table_out, "MR_EN", REG_MR_EN, ACCESS_RW, 1, 32'h0, 32'h0000_FFFF);
    add_register(table_out, "MR_VAL0", REG_MR_VAL0, ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
    add_register(table_out, "MR_VAL1", REG_MR_VAL0 + 12'h4, ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
    add_register(table_out, "MR_VAL2", REG_MR_VAL0 + 12'h8, ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
    add_register(table_out, "MR_VAL3", REG_MR_VAL0 + 12'hC, ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
    add_register(table_out, "CE_COUNT", REG_CE_COUNT, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "CE_ADDR", REG_CE_ADDR, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "UE_COUNT", REG_UE_COUNT, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "UE_ADDR", REG_UE_ADDR, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "RMW_UE_COUNT", REG_RMW_UE_COUNT, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "RMW_UE_ADDR", REG_RMW_UE_ADDR, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "PAR_CA_COUNT", REG_PAR_CA_COUNT, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "PAR_WD_COUNT", REG_PAR_WD_COUNT, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "PAR_RD_COUNT", REG_PAR_RD_COUNT, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "PAR_FIRST", REG_PAR_FIRST, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "PAR_STAMP", REG_PAR_STAMP, ACCESS_RO, 0, 32'h0, 32'h0);
    add_register(table_out, "PHY_ERR", REG_PHY_ERR, ACCESS_RO, 0, 32'h0, 32'h0);
  endfunction

  // check bookkeeping
  int unsigned check_count = 0;
  int unsigned error_count = 0;
  longint unsigned cycle = 0;

  function automatic void pass_check();
    check_count++;
  endfunction

  function automatic void fail_check(string message);
    error_count++;
    $error("[cycle %0d] %s", cycle, message);
    if (error_count >= 20) $fatal(1, "TEST FAILED after %0d errors", error_count);
  endfunction

  function automatic void expect_true(bit condition, string message);
    check_count++;
    if (!condition) fail_check(message);
  endfunction

  // reset address map
  typedef struct {
    bit pc;
    int bank;
    int row;
    int col;
  } tb_location_t;

  function automatic int bank_bits();
    return $clog2(num_banks);
  endfunction

  function automatic longint unsigned capacity_bytes();
    return longint'(NUM_PC) * num_banks * (longint'(1) << row_width) * 1024;
  endfunction

  function automatic tb_location_t decode_line(longint unsigned line);
    tb_location_t location;
    location.pc   = line[0];
    location.col  = int'((line >> 1) & 15);
    location.bank = int'((line >> 5) & (num_banks - 1));
    location.row  = int'((line >> (5 + bank_bits())) & ((1 << row_width) - 1));
    return location;
  endfunction

  function automatic longint unsigned encode_line(bit pc, int bank, int row, int col);
    longint unsigned line;
    line = longint'(pc) | (longint'(col) << 1) | (longint'(bank) << 5) |
        (longint'(row) << (5 + bank_bits()));
    return line;
  endfunction

  function automatic longint unsigned line_address(bit pc, int bank, int row, int col);
    return encode_line(pc, bank, row, col) << LINE_OFFSET_WIDTH;
  endfunction

  // device storage, one entry an atom
  typedef struct {
    bit [ATOM_WIDTH-1:0] data;
    bit [ATOM_CHECK_WIDTH-1:0] dm;
  } tb_atom_t;

  function automatic longint unsigned atom_key(bit pc, int bank, int row, int atom_col);
    return (longint'(pc) << 40) | (longint'(bank) << 32) | (longint'(row) << 8) | longint'(atom_col);
  endfunction

  class tb_device;
    tb_atom_t atoms[longint unsigned];

    function void clear();
      atoms.delete();
    endfunction

    function tb_atom_t read_atom(longint unsigned key);
      tb_atom_t value;
      value.data = '0;
      value.dm   = '0;
      if (atoms.exists(key)) value = atoms[key];
      return value;
    endfunction

    function void write_word(longint unsigned key, int word, bit [SLOT_DATA_WIDTH-1:0] data,
                             bit [SLOT_DM_WIDTH-1:0] dm, bit ecc);
      tb_atom_t value;
      value = read_atom(key);
      for (int b = 0; b < SLOT_DM_WIDTH; b++) begin
        if (ecc || !dm[b]) value.data[word*SLOT_DATA_WIDTH+8*b+:8] = data[8*b+:8];
      end
      value.dm[word*SLOT_DM_WIDTH+:SLOT_DM_WIDTH] = dm;
      atoms[key] = value;
    endfunction

    // flip stored data bits of one atom
    function void flip(longint unsigned key, bit [ATOM_WIDTH-1:0] mask);
      tb_atom_t value;
      value = read_atom(key);
      value.data ^= mask;
      atoms[key] = value;
    endfunction
  endclass

  tb_device device = new();

  // AXI burst as issued by the bench
  class tb_burst;
    bit is_write;
    int unsigned id;
    bit [AXI_ADDR_WIDTH-1:0] addr;
    int unsigned len;
    int unsigned size;
    bit [1:0] kind;
    bit lock;
    bit [AXI_DATA_WIDTH-1:0] data[];
    bit [AXI_STRB_WIDTH-1:0] strb[];
    bit [1:0] expect_resp;
    bit resp_either;
    bit strict_old;
    longint unsigned t_request;
    longint unsigned t_response;
    bit responded;
    int beats_seen;
    longint last_column_slot = -1;
    longint w_cycles[$];

    function int unsigned bytes_per_beat();
      return 1 << size;
    endfunction

    function bit [AXI_ADDR_WIDTH-1:0] beat_address(int beat);
      longint unsigned bytes;
      longint unsigned aligned;
      longint unsigned total;
      longint unsigned base;
      longint unsigned address;
      bytes   = bytes_per_beat();
      aligned = (longint'(addr) / bytes) * bytes;
      case (kind)
        BURST_FIXED: address = addr;
        BURST_WRAP: begin
          total = bytes * (len + 1);
          base = (longint'(addr) / total) * total;
          address = longint'(addr) + beat * bytes;
          if (address >= base + total) address -= total;
        end
        default: address = (beat == 0) ? longint'(addr) : aligned + beat * bytes;
      endcase
      return address[AXI_ADDR_WIDTH-1:0];
    endfunction

    // byte lanes of one beat, inclusive
    function void lanes(int beat, output int low, output int high);
      longint unsigned address;
      longint unsigned bytes;
      address = beat_address(beat);
      bytes = bytes_per_beat();
      low = int'(address % AXI_STRB_WIDTH);
      high = int'(((address / bytes) * bytes + bytes - 1) % AXI_STRB_WIDTH);
    endfunction

    function void fill(bit full_strobes);
      int low;
      int high;
      data = new[len + 1];
      strb = new[len + 1];
      for (int beat = 0; beat <= len; beat++) begin
        for (int word = 0; word < AXI_DATA_WIDTH / 32; word++) data[beat][32*word+:32] = $urandom;
        lanes(beat, low, high);
        strb[beat] = '0;
        for (int lane = low; lane <= high; lane++) begin
          strb[beat][lane] = full_strobes ? 1'b1 : 1'($urandom_range(0, 3) != 0);
        end
      end
    endfunction
  endclass

  function automatic tb_burst make_burst(bit is_write, int unsigned id, longint unsigned addr,
                                         int unsigned len, int unsigned size, bit [1:0] kind);
    tb_burst burst = new();
    burst.is_write = is_write;
    burst.id = id;
    burst.addr = addr[AXI_ADDR_WIDTH-1:0];
    burst.len = len;
    burst.size = size;
    burst.kind = kind;
    burst.lock = 1'b0;
    burst.expect_resp = RESP_OKAY;
    if (is_write) burst.fill(1'b1);
    return burst;
  endfunction

  // ECC state of one stored codeword, kept by the reference model
  typedef enum int {
    FAULT_SINGLE,
    FAULT_DOUBLE,
    FAULT_POISON
  } tb_fault_kind_e;

  typedef struct {
    tb_fault_kind_e kind;
    bit [63:0] flips;
  } tb_fault_t;

  // transaction-level reference model
  class tb_ref_model;
    bit [7:0] image[longint unsigned];
    tb_burst recent_writes[$];
    tb_burst reads_by_id[int unsigned][$];
    tb_burst writes_in_order[$];
    tb_fault_t faults[longint unsigned];
    int unsigned outstanding_reads;
    bit unwritten_known = 1'b1;
    bit [1:0] error_mode_resp = RESP_OKAY;
    bit error_mode = 1'b0;
    bit error_either = 1'b0;
    int unsigned reads_done = 0;
    int unsigned writes_done = 0;
    int unsigned beats_checked = 0;
    longint unsigned first_served = '1;

    function void clear();
      image.delete();
      recent_writes.delete();
      reads_by_id.delete();
      writes_in_order.delete();
      faults.delete();
      outstanding_reads = 0;
    endfunction

    function bit above_capacity(tb_burst burst);
      return longint'(burst.addr) >= capacity_bytes();
    endfunction

    // requests from two cycles after the first cycle with CATTRIP high are refused
    function void predict_resp(tb_burst burst);
      burst.resp_either = 1'b0;
      if (above_capacity(burst)) burst.expect_resp = RESP_DECERR;
      else if (cattrip_first_cycle >= 0 && longint'(burst.t_request) >= cattrip_first_cycle) begin
        burst.expect_resp = RESP_SLVERR;
        burst.resp_either = longint'(burst.t_request) < cattrip_first_cycle + 2;
      end else if (error_mode) begin
        burst.expect_resp = error_mode_resp;
        burst.resp_either = error_either;
      end else burst.expect_resp = RESP_OKAY;
    endfunction

    // requests accepted from a cycle on may get either the error or a normal response
    function void relax_errors_since(longint unsigned since);
      foreach (reads_by_id[id]) begin
        for (int i = 0; i < reads_by_id[id].size(); i++) begin
          if (reads_by_id[id][i].t_request >= since && reads_by_id[id][i].expect_resp == RESP_SLVERR)
            reads_by_id[id][i].resp_either = 1'b1;
        end
      end
      foreach (writes_in_order[i]) begin
        if (writes_in_order[i].t_request >= since && writes_in_order[i].expect_resp == RESP_SLVERR &&
            !writes_in_order[i].resp_either) begin
          writes_in_order[i].resp_either = 1'b1;
          recent_writes.push_back(writes_in_order[i]);
        end
      end
    endfunction

    function void read_accepted(tb_burst burst, longint unsigned now);
      burst.t_request  = now;
      burst.beats_seen = 0;
      predict_resp(burst);
      reads_by_id[burst.id].push_back(burst);
      outstanding_reads++;
    endfunction

    function void write_accepted(tb_burst burst, longint unsigned now);
      burst.t_request = now;
      burst.responded = 1'b0;
      predict_resp(burst);
      writes_in_order.push_back(burst);
      if (burst.expect_resp == RESP_OKAY || burst.resp_either) recent_writes.push_back(burst);
    endfunction

    function longint unsigned oldest_read_time();
      longint unsigned oldest = '1;
      foreach (reads_by_id[id]) begin
        if (reads_by_id[id].size() != 0 && reads_by_id[id][0].t_request < oldest)
          oldest = reads_by_id[id][0].t_request;
      end
      return oldest;
    endfunction

    // a write is folded into the image once no outstanding read could still see older data
    function void retire();
      longint unsigned oldest;
      oldest = oldest_read_time();
      while (recent_writes.size() != 0 && recent_writes[0].responded &&
             recent_writes[0].t_response < oldest) begin
        apply_write(recent_writes[0]);
        void'(recent_writes.pop_front());
      end
    endfunction

    function void apply_write(tb_burst burst);
      int low;
      int high;
      longint unsigned base;
      if (burst.expect_resp != RESP_OKAY) return;
      for (int beat = 0; beat <= burst.len; beat++) begin
        burst.lanes(beat, low, high);
        base = (longint'(burst.beat_address(beat)) / AXI_STRB_WIDTH) * AXI_STRB_WIDTH;
        for (int lane = low; lane <= high; lane++) begin
          if (burst.strb[beat][lane]) begin
            image[base+lane] = burst.data[beat][8*lane+:8];
            write_clears_fault(base + lane);
          end
        end
        if (ecc_mode) atom_written(burst, beat, base);
      end
    endfunction

    // written bytes no longer carry a fault
    function void write_clears_fault(longint unsigned address);
      longint unsigned key;
      key = address >> 3;
      if (faults.exists(key)) faults[key].flips[8*(address%8)+:8] = '0;
    endfunction

    // an ECC write rewrites whole atoms through a read-modify-write
    function void atom_written(tb_burst burst, int beat, longint unsigned base);
      bit [3:0] touched;
      bit [7:0] covered[4];
      int low;
      int high;
      longint unsigned key;
      burst.lanes(beat, low, high);
      for (int atom = 0; atom < ATOMS_PER_LINE; atom++) begin
        touched = '0;
        for (int cw = 0; cw < CODEWORDS_PER_ATOM; cw++) begin
          covered[cw] = '0;
          for (int b = 0; b < 8; b++) begin
            int lane;
            lane = 32 * atom + 8 * cw + b;
            if (lane >= low && lane <= high && burst.strb[beat][lane]) covered[cw][b] = 1'b1;
          end
          if (covered[cw] != '0) touched[cw] = 1'b1;
        end
        if (touched == '0) continue;
        for (int cw = 0; cw < CODEWORDS_PER_ATOM; cw++) begin
          key = (base >> 3) + 4 * atom + cw;
          if (!faults.exists(key)) continue;
          if (covered[cw] == 8'hff || faults[key].kind == FAULT_SINGLE) faults.delete(key);
          else faults[key].kind = FAULT_POISON;
        end
      end
    endfunction

    // value a byte had for a read accepted at t_read
    function bit base_value(longint unsigned address, longint unsigned t_read,
                            output bit [7:0] value);
      bit known;
      known = image.exists(address) || unwritten_known;
      value = image.exists(address) ? image[address] : 8'h00;
      foreach (recent_writes[i]) begin
        bit [7:0] candidate;
        if (recent_writes[i].responded && recent_writes[i].t_response < t_read && write_value(
                recent_writes[i], address, candidate
            )) begin
          value = candidate;
          known = 1'b1;
        end
      end
      return known;
    endfunction

    // last value a write burst puts on a byte
    function bit write_value(tb_burst burst, longint unsigned address, output bit [7:0] value);
      int low;
      int high;
      longint unsigned base;
      bit found;
      found = 1'b0;
      value = '0;
      if (burst.expect_resp != RESP_OKAY) return 1'b0;
      for (int beat = 0; beat <= burst.len; beat++) begin
        base = (longint'(burst.beat_address(beat)) / AXI_STRB_WIDTH) * AXI_STRB_WIDTH;
        if (address < base || address >= base + AXI_STRB_WIDTH) continue;
        burst.lanes(beat, low, high);
        if (int'(address - base) >= low && int'(address - base) <= high &&
            burst.strb[beat][address-base]) begin
          value = burst.data[beat][8*(address-base)+:8];
          found = 1'b1;
        end
      end
      return found;
    endfunction

    function bit beat_has_ue(tb_burst burst, int beat);
      int low;
      int high;
      longint unsigned base;
      bit [1:0] atoms;
      burst.lanes(beat, low, high);
      base  = (longint'(burst.beat_address(beat)) / AXI_STRB_WIDTH) * AXI_STRB_WIDTH;
      atoms = '0;
      for (int lane = low; lane <= high; lane++) atoms[lane/32] = 1'b1;
      for (int atom = 0; atom < ATOMS_PER_LINE; atom++) begin
        if (!atoms[atom]) continue;
        for (int cw = 0; cw < CODEWORDS_PER_ATOM; cw++) begin
          longint unsigned key;
          key = (base >> 3) + 4 * atom + cw;
          if (faults.exists(key) && faults[key].kind != FAULT_SINGLE) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function int count_bad(bit [AXI_DATA_WIDTH-1:0] data, bit [7:0] expected[AXI_STRB_WIDTH],
                           bit known[AXI_STRB_WIDTH], int low, int high, longint unsigned base,
                           output string detail);
      int bad;
      bad = 0;
      detail = "";
      for (int lane = low; lane <= high; lane++) begin
        if (!known[lane] || data[8*lane+:8] == expected[lane]) continue;
        if (bad < 4)
          detail = {
            detail,
            $sformatf(" byte %h seen %h expected %h;", base + lane, data[8*lane+:8], expected[lane])
          };
        bad++;
      end
      return bad;
    endfunction

    function void check_r(int unsigned id, bit [AXI_DATA_WIDTH-1:0] data, bit [1:0] resp, bit last,
                          longint unsigned now);
      bit [7:0] expected[AXI_STRB_WIDTH];
      bit known[AXI_STRB_WIDTH];
      tb_burst burst;
      int beat;
      int low;
      int high;
      longint unsigned base;
      bit [1:0] want;
      bit ue;
      int bad_lanes;
      string detail;
      if (!reads_by_id.exists(id) || reads_by_id[id].size() == 0) begin
        fail_check($sformatf("R beat with ID %0h and no read outstanding on that ID", id));
        return;
      end
      burst = reads_by_id[id][0];
      beat  = burst.beats_seen;
      burst.lanes(beat, low, high);
      base = (longint'(burst.beat_address(beat)) / AXI_STRB_WIDTH) * AXI_STRB_WIDTH;
      beats_checked++;

      // response
      ue   = 1'b0;
      want = burst.expect_resp;
      if (want == RESP_OKAY && ecc_mode) begin
        ue = beat_has_ue(burst, beat);
        if (ue) want = RESP_SLVERR;
      end
      if (burst.resp_either)
        expect_true(resp == want || resp == RESP_OKAY, $sformatf(
                    "read ID %0h addr %h beat %0d: RRESP %0d, expected %0d or OKAY",
                    id,
                    burst.addr,
                    beat,
                    resp,
                    want
                    ));
      else
        expect_true(resp == want, $sformatf(
                    "read ID %0h addr %h beat %0d: RRESP %0d, expected %0d",
                    id,
                    burst.addr,
                    beat,
                    resp,
                    want
                    ));
      expect_true(last == (beat == burst.len), $sformatf(
                  "read ID %0h addr %h beat %0d of %0d: RLAST %0d",
                  id,
                  burst.addr,
                  beat,
                  burst.len + 1,
                  last
                  ));

      // the beat must show the line as it was at the AR handshake or after some prefix, in AW
      // order, of the write beats that overlap the read, never a mix of the two.
      if (burst.expect_resp != RESP_OKAY && resp != RESP_OKAY) begin
        for (int lane = low; lane <= high; lane++) begin
          expected[lane] = 8'h00;
          known[lane] = 1'b1;
        end
      end else begin
        for (int lane = low; lane <= high; lane++) begin
          longint unsigned address;
          address = base + lane;
          known[lane] = base_value(address, burst.t_request, expected[lane]);
          if (ecc_mode && faults.exists(address >> 3) && faults[address>>3].kind != FAULT_SINGLE)
            expected[lane] ^= faults[address>>3].flips[8*(address%8)+:8];
        end
      end
      bad_lanes = count_bad(data, expected, known, low, high, base, detail);
      if (bad_lanes != 0 && resp == RESP_OKAY && !burst.strict_old) begin
        foreach (recent_writes[i]) begin
          tb_burst write_burst;
          write_burst = recent_writes[i];
          if (write_burst.responded && write_burst.t_response < burst.t_request) continue;
          if (write_burst.t_request > now || write_burst.expect_resp != RESP_OKAY) continue;
          for (
              int write_beat = 0; write_beat <= write_burst.len && bad_lanes != 0; write_beat++
          ) begin
            int write_low;
            int write_high;
            string unused;
            if ((longint'(write_burst.beat_address(
                    write_beat
                )) / AXI_STRB_WIDTH) * AXI_STRB_WIDTH != base)
              continue;
            write_burst.lanes(write_beat, write_low, write_high);
            for (int lane = write_low; lane <= write_high; lane++) begin
              if (write_burst.strb[write_beat][lane]) begin
                expected[lane] = write_burst.data[write_beat][8*lane+:8];
                known[lane] = 1'b1;
              end
            end
            if (count_bad(data, expected, known, low, high, base, unused) == 0) bad_lanes = 0;
          end
          if (bad_lanes == 0) break;
        end
      end
      expect_true(
          bad_lanes == 0, $sformatf(
          "read ID %0h addr %h beat %0d: %0d bad bytes:%s", id, burst.addr, beat, bad_lanes, detail
          ));

      if (burst.resp_either && resp == RESP_OKAY && burst.t_request < first_served)
        first_served = burst.t_request;
      burst.beats_seen++;
      if (burst.beats_seen > burst.len) begin
        void'(reads_by_id[id].pop_front());
        outstanding_reads--;
        reads_done++;
        retire();
      end
    endfunction

    function void check_b(int unsigned id, bit [1:0] resp, longint unsigned now);
      tb_burst burst;
      if (writes_in_order.size() == 0) begin
        fail_check($sformatf("B with ID %0h and no write outstanding", id));
        return;
      end
      burst = writes_in_order.pop_front();
      expect_true(id == burst.id, $sformatf("B ID %0h, expected %0h (B in AW order)", id, burst.id
                  ));
      if (burst.resp_either) begin
        expect_true(
            resp == burst.expect_resp || resp == RESP_OKAY, $sformatf(
            "write addr %h: BRESP %0d, expected %0d or OKAY", burst.addr, resp, burst.expect_resp));
        if (resp != RESP_OKAY) burst.expect_resp = resp;
        else burst.expect_resp = RESP_OKAY;
      end else
        expect_true(
            resp == burst.expect_resp, $sformatf(
            "write ID %0h addr %h: BRESP %0d, expected %0d", id, burst.addr, resp, burst.expect_resp
            ));
      burst.responded  = 1'b1;
      burst.t_response = now;
      writes_done++;
      retire();
    endfunction

    function int unsigned writes_outstanding();
      return writes_in_order.size();
    endfunction

    // mark one stored codeword as carrying bit flips
    function void add_fault(longint unsigned address, tb_fault_kind_e kind, bit [63:0] flips);
      tb_fault_t fault;
      fault.kind = kind;
      fault.flips = flips;
      faults[address>>3] = fault;
    endfunction

  endclass

  tb_ref_model model = new();

endpackage
