// AXI traffic as the tests see it

int valid_gap_percent = 0;
int ready_percent = 100;

tb_burst ar_queue[$];
tb_burst aw_queue[$];
tb_burst w_queue[$];
bit ar_busy = 1'b0;
bit aw_busy = 1'b0;
bit w_busy = 1'b0;
int w_beat = 0;

longint unsigned last_ar_cycle;
longint unsigned r_beats = 0;
longint unsigned b_count = 0;
longint unsigned ar_count = 0;
longint unsigned aw_count = 0;
longint unsigned data_slots = 0;
longint unsigned release_cycle = 0;

// read bursts and R handshakes since reset, for the entry limits of read lines
tb_burst ar_log[$];
longint r_handshakes[$];

// drop everything the bench holds for the AXI port
function void flush_axi();
  ar_queue.delete();
  aw_queue.delete();
  w_queue.delete();
  w_beat = 0;
endfunction

function void send_read(tb_burst burst);
  burst.is_write = 1'b0;
  burst.id = burst.id % id_count;
  ar_queue.push_back(burst);
endfunction

function void send_write(tb_burst burst);
  burst.is_write = 1'b1;
  burst.id = burst.id % id_count;
  aw_queue.push_back(burst);
  w_queue.push_back(burst);
endfunction

function bit axi_idle();
  return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 && !ar_busy &&
      !aw_busy && !w_busy && model.outstanding_reads == 0 && model.writes_outstanding() == 0;
endfunction

// wait for every queued burst to complete
task wait_idle(int limit = 100000, string what = "traffic");
  int waited;
  waited = 0;
  while (!axi_idle() && waited < limit) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(axi_idle(), $sformatf(
              "%s did not complete within %0d cycles: %0d reads and %0d writes outstanding, %0d queued",
              what,
              limit,
              model.outstanding_reads,
              model.writes_outstanding(),
              ar_queue.size() + aw_queue.size()
              ));
  model.retire();
endtask

function void write_line(longint unsigned address, int unsigned id = 0);
  send_write(make_burst(1'b1, id, address, 0, 6, BURST_INCR));
endfunction

function void read_line(longint unsigned address, int unsigned id = 0);
  send_read(make_burst(1'b0, id, address, 0, 6, BURST_INCR));
endfunction

task apply_reset(int cycles);
  vif.rst_n <= 1'b0;
  repeat (cycles) @(posedge vif.clk);
  flush_axi();
  model.clear();
  order.clear();
  cattrip_level = 1'b0;
  cattrip_first_cycle = -1;
  parity_first_cycle = -1;
  vif.rst_n <= 1'b1;
  release_cycle = cycle + 1;
  @(posedge vif.clk);
endtask
