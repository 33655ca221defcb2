module thb_cmd_capture
  import thb_pkg::*;
#(
    parameter int unsigned PC = 0,
    parameter int unsigned TAG_DEPTH = 32
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  thb_slot_data_t [         NUM_SLOTS-1:0] rdata,
    input  logic                                    push,
    input  thb_dec_tag_t                            push_tag,
    output logic                                    room,
    output logic                                    dec_in_valid,
    output thb_atom_t                               dec_in,
    output thb_dec_tag_t                            dec_in_tag,
    input  logic                                    dec_out_valid,
    input  logic           [        ATOM_WIDTH-1:0] dec_out_data,
    input  thb_dec_tag_t                            dec_out_tag,
    input  logic           [CODEWORDS_PER_ATOM-1:0] dec_out_ue,
    output thb_rd_line_t                            rd_line,
    output thb_rmw_err_t                            rmw_err,
    output logic                                    phy_err,
    output logic                                    busy
);

  localparam int unsigned TAG_IDX_WIDTH = $clog2(TAG_DEPTH);
  localparam int unsigned TAG_COUNT_WIDTH = TAG_IDX_WIDTH + 1;

  // input register
  thb_slot_data_t [NUM_SLOTS-1:0] word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= '0;
    end else begin
      word <= rdata;
    end
  end

  // tag FIFO in issue order
  thb_dec_tag_t                       tags       [TAG_DEPTH];
  logic         [  TAG_IDX_WIDTH-1:0] write_ptr;
  logic         [  TAG_IDX_WIDTH-1:0] read_ptr;
  logic         [TAG_COUNT_WIDTH-1:0] tag_count;
  logic                               pop;
  logic         [TAG_COUNT_WIDTH-1:0] count_up;
  logic         [TAG_COUNT_WIDTH-1:0] count_down;
  logic         [TAG_COUNT_WIDTH-1:0] count_next;
  logic                               push_q;
  thb_dec_tag_t                       push_tag_q;

  // Both neighbours of the count are formed from registers, so the push, which comes late from
  // the issue, only selects among them.
  assign count_up   = tag_count + 1'b1;
  assign count_down = tag_count - 1'b1;

  always_comb begin
    count_next = tag_count;
    if (push && !pop) begin
      count_next = count_up;
    end else if (pop && !push) begin
      count_next = count_down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      tag_count <= '0;
      room      <= 1'b0;
      push_q    <= 1'b0;
    end else begin
      push_q <= push;
      if (push_q) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      tag_count <= count_next;
      room <= count_next != TAG_COUNT_WIDTH'(TAG_DEPTH);
    end
  end

  // The issue decides the push late in its cycle, so the tag is written a cycle later from a
  // register. The read data of that command reaches the atom pairing two cycles after the issue
  // at the earliest, even at RL 0, and finds the tag written.
  always_ff @(posedge clk) begin
    push_tag_q <= push_tag;
    if (push_q) begin
      tags[write_ptr] <= push_tag_q;
    end
  end

  typedef struct packed {
    logic [SLOT_DATA_WIDTH-1:0] data;
    logic [SLOT_DM_WIDTH-1:0]   dm;
  } word_t;

  // pair words into atoms. A word that would start an atom while no read is
  // outstanding is dropped and reported
  logic  half_valid;
  word_t half;
  logic  half_next_valid;
  word_t half_next;
  logic  atom_valid;
  word_t atom_low;
  word_t atom_high;
  word_t word_bits       [NUM_SLOTS];
  logic  waiting;
  logic  after_pop;

  assign word_bits[0] = '{data: word[0].data, dm: word[0].dm};
  assign word_bits[1] = '{data: word[1].data, dm: word[1].dm};
  assign waiting = tag_count != '0;
  assign after_pop = tag_count > TAG_COUNT_WIDTH'(1);

  always_comb begin
    atom_valid      = 1'b0;
    atom_low        = half;
    atom_high       = word_bits[0];
    half_next_valid = half_valid;
    half_next       = half;
    phy_err         = 1'b0;
    if (half_valid) begin
      atom_valid = word[0].valid || word[1].valid;
      atom_high  = word[0].valid ? word_bits[0] : word_bits[1];
      if (word[0].valid && word[1].valid) begin
        half_next_valid = after_pop;
        half_next       = word_bits[1];
        phy_err         = !after_pop;
      end else if (word[0].valid || word[1].valid) begin
        half_next_valid = 1'b0;
      end
    end else if (word[0].valid && word[1].valid) begin
      atom_valid = waiting;
      atom_low   = word_bits[0];
      atom_high  = word_bits[1];
      phy_err    = !waiting;
    end else if (word[0].valid || word[1].valid) begin
      half_next_valid = waiting;
      half_next       = word[0].valid ? word_bits[0] : word_bits[1];
      phy_err         = !waiting;
    end
  end

  assign pop = atom_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
      half       <= '0;
    end else begin
      half_valid <= half_next_valid;
      half       <= half_next;
    end
  end

  assign dec_in_valid = atom_valid;
  assign dec_in = '{data: {atom_high.data, atom_low.data}, check: {atom_high.dm, atom_low.dm}};
  assign dec_in_tag = tags[read_ptr];

  // line assembly after the decoder
  logic                     line_atom;
  logic                     line_done;
  logic                     first_valid;
  logic [   ATOM_WIDTH-1:0] first_data;
  logic                     first_error;
  logic [ROB_IDX_WIDTH-1:0] first_rob;
  logic                     atom_error;

  assign line_atom  = dec_out_valid && !dec_out_tag.col_tag.rmw;
  assign line_done  = line_atom && dec_out_tag.col_tag.last;
  assign atom_error = |dec_out_ue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
    end else if (line_atom) begin
      first_valid <= !dec_out_tag.col_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    if (line_atom && !dec_out_tag.col_tag.last) begin
      first_data  <= dec_out_data;
      first_error <= atom_error;
      first_rob   <= dec_out_tag.col_tag.rob;
    end
  end

  always_comb begin
    rd_line       = '0;
    rd_line.valid = line_done;
    rd_line.rob   = dec_out_tag.col_tag.rob;
    if (dec_out_tag.col_tag.atom) begin
      rd_line.data  = {dec_out_data, first_valid ? first_data : ATOM_WIDTH'(0)};
      rd_line.error = atom_error || (first_valid && first_error);
    end else begin
      rd_line.data  = {ATOM_WIDTH'(0), dec_out_data};
      rd_line.error = atom_error;
    end
  end

  // read-modify-write read with an uncorrectable codeword
  always_comb begin
    rmw_err           = '0;
    rmw_err.valid     = dec_out_valid && dec_out_tag.col_tag.rmw && atom_error;
    rmw_err.addr.pc   = 1'(PC);
    rmw_err.addr.bank = dec_out_tag.bank;
    rmw_err.addr.row  = dec_out_tag.row;
    rmw_err.addr.col  = dec_out_tag.col;
    for (int unsigned word_index = 0; word_index < CODEWORDS_PER_ATOM; word_index++) begin
      if (dec_out_ue[word_index]) begin
        rmw_err.addr.codeword = 2'(word_index);
      end
    end
  end

  assign busy = waiting || half_valid || first_valid || word[0].valid || word[1].valid;

  // assertions
  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (tag_count != TAG_COUNT_WIDTH'(TAG_DEPTH) || pop));
  a_tag_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> waiting);
  a_tag_written_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !(push_q && write_ptr == read_ptr));
  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room);
  a_second_atom_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_atom && first_valid |-> dec_out_tag.col_tag.atom && dec_out_tag.col_tag.rob == first_rob);
  a_first_atom_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_atom && !dec_out_tag.col_tag.last |-> !dec_out_tag.col_tag.atom);

endmodule
