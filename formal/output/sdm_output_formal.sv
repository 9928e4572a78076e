// Formal harness of the output unit: hold-back order, invalidation and flags, FIFO order.
module sdm_output_formal
  import sdm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_valid,
    input out_record_t            i_record,
    input logic                   i_invalidate,
    input logic      [NUM_CH-1:0] i_remove,
    input logic      [NUM_CH-1:0] i_restart_hold,
    input logic                   i_m_axis_tready
);

  localparam int FREE_W = $clog2(OUT_FIFO_DEPTH) + 1;
  localparam int SEQ_BITS = $clog2(HOLD_DEPTH) + 3;
  localparam int WORD_BITS = $clog2(OUT_FIFO_DEPTH) + 3;

  logic [       NUM_CH-1:0] busy;
  logic [       FREE_W-1:0] fifo_free;
  logic                     tvalid;
  logic [  OUT_TDATA_W-1:0] tdata;

  sdm_output u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .i_record       (i_record),
      .i_invalidate   (i_invalidate),
      .i_remove       (i_remove),
      .i_restart_hold (i_restart_hold),
      .o_busy         (busy),
      .o_fifo_free    (fifo_free),
      .o_m_axis_tvalid(tvalid),
      .i_m_axis_tready(i_m_axis_tready),
      .o_m_axis_tdata (tdata)
  );

  // ENVIRONMENT
  // Reset in the first cycle only. The symbol scheduler sends at most one record per
  // two-cycle slot, on phase 0, only with a credit, and never to a channel that is
  // being removed.
  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
    if (i_valid) begin
      assume (!u_dut.phase_r);
      assume (fifo_free != '0);
      assume (!busy[i_record.ch] && !i_remove[i_record.ch]);
    end
  end

  // A register with no initial value that holds itself is a free constant
  logic [    CH_W-1:0] track_ch;
  logic [SEQ_BITS-1:0] track_seq;
  logic [WORD_BITS-1:0] track_word;

  always_ff @(posedge i_clk) begin
    track_ch   <= track_ch;
    track_seq  <= track_seq;
    track_word <= track_word;
  end

  // HOLD-BACK OF THE TRACKED CHANNEL
  // Records of the tracked channel are numbered as they arrive, as their departure is
  // decided and as they are pushed into the FIFO. The record numbered track_seq is
  // kept, and it must leave invalid when its valid bit was clear, when an event came
  // with it or with a later record of its channel before its departure was decided,
  // when its channel was removed while it was held, or when it departs with a later
  // record while a restart of its channel waits for the copy.
  logic                arrive_track;
  logic                decide_track;
  logic                push_track;
  logic [SEQ_BITS-1:0] arrive_seq_r;
  logic [SEQ_BITS-1:0] decide_seq_r;
  logic [SEQ_BITS-1:0] push_seq_r;
  logic                kept_r;
  logic                decided_r;
  logic                tainted_r;
  out_record_t         kept_record_r;
  logic                held_now;
  logic [SEQ_BITS-1:0] in_flight;
  logic                checked_r;
  out_record_t         expected_record;

  assign arrive_track = i_valid && i_record.ch == track_ch;
  assign decide_track = u_dut.depart_nxt && u_dut.depart_ch_nxt == track_ch;
  assign push_track = u_dut.push && u_dut.push_record.ch == track_ch;
  assign held_now = kept_r && !decided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_seq_r <= '0;
      decide_seq_r <= '0;
      push_seq_r   <= '0;
      kept_r       <= 1'b0;
      decided_r    <= 1'b0;
      tainted_r    <= 1'b0;
      checked_r    <= 1'b0;
    end else begin
      if (arrive_track) begin
        arrive_seq_r <= arrive_seq_r + 1'b1;
        if (arrive_seq_r == track_seq && !kept_r) begin
          kept_r <= 1'b1;
          kept_record_r <= i_record;
          kept_record_r.reserved <= '0;
          tainted_r <= !i_record.valid || i_invalidate;
        end
        if (held_now && i_invalidate) tainted_r <= 1'b1;
      end
      if (i_remove[track_ch] && held_now) tainted_r <= 1'b1;
      if (decide_track) begin
        decide_seq_r <= decide_seq_r + 1'b1;
        if (kept_r && decide_seq_r == track_seq) begin
          decided_r <= 1'b1;
          if (i_valid && i_restart_hold[track_ch]) tainted_r <= 1'b1;
        end
      end
      if (push_track) begin
        push_seq_r <= push_seq_r + 1'b1;
        if (kept_r && push_seq_r == track_seq) checked_r <= 1'b1;
      end
    end
  end

  always_comb begin
    expected_record = kept_record_r;
    expected_record.valid = !tainted_r;
  end

  always_comb begin
    in_flight = SEQ_BITS'(u_dut.fill_r[track_ch]);
    for (int stage = 0; stage < 2; stage++) begin
      if (u_dut.depart_pipe_r[stage] && u_dut.depart_ch_pipe_r[stage] == track_ch) begin
        in_flight = in_flight + 1'b1;
      end
    end
  end

  // OUTPUT FIFO
  // Every word is numbered as it is pushed and as it is taken at the stream port. The
  // word numbered track_word is kept and must be the word taken with that number.
  logic                   take;
  logic [WORD_BITS-1:0]   word_push_r;
  logic [WORD_BITS-1:0]   word_take_r;
  logic                   word_kept_r;
  logic                   word_checked_r;
  logic [OUT_TDATA_W-1:0] kept_word_r;
  logic [WORD_BITS-1:0]   words_inside;
  logic                   stall_r;
  logic [OUT_TDATA_W-1:0] stall_data_r;

  assign take = tvalid && i_m_axis_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_push_r <= '0;
      word_take_r <= '0;
      word_kept_r <= 1'b0;
      word_checked_r <= 1'b0;
      stall_r     <= 1'b0;
    end else begin
      if (u_dut.push) begin
        word_push_r <= word_push_r + 1'b1;
        if (word_push_r == track_word && !word_kept_r) begin
          word_kept_r <= 1'b1;
          kept_word_r <= OUT_TDATA_W'(u_dut.push_record);
        end
      end
      if (take) begin
        word_take_r <= word_take_r + 1'b1;
        if (word_kept_r && word_take_r == track_word) word_checked_r <= 1'b1;
      end
      stall_r <= tvalid && !i_m_axis_tready;
      stall_data_r <= tdata;
    end
  end

  assign words_inside = WORD_BITS'(u_dut.count_r) + WORD_BITS'(u_dut.pop_pipe_r[0]) +
                        WORD_BITS'(u_dut.pop_pipe_r[1]) + WORD_BITS'(u_dut.skid_count_r);

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
`ifndef FIFO_ONLY
      // Every arrival is held, on its way to the FIFO or pushed, exactly once
      a_holdback_count : assert (arrive_seq_r - push_seq_r == in_flight);
      a_decide_count : assert (arrive_seq_r - decide_seq_r == SEQ_BITS'(u_dut.fill_r[track_ch]));
      a_invalidate_bound : assert (u_dut.invalidate_r[track_ch] <= u_dut.fill_r[track_ch]);
      if (push_track && kept_r && !checked_r && push_seq_r == track_seq) begin
        a_record_exact : assert (u_dut.push_record == expected_record);
      end
`endif
      // Every pushed word is in the FIFO, on its way to the skid stage or taken, once
      a_fifo_count : assert (word_push_r - word_take_r == words_inside);
      a_fifo_no_overflow : assert (u_dut.count_r <= ($clog2(OUT_FIFO_DEPTH) + 1)'(OUT_FIFO_DEPTH));
      if (take && word_kept_r && !word_checked_r && word_take_r == track_word) begin
        a_fifo_in_order : assert (tdata == kept_word_r);
      end
      if (stall_r) begin
        a_tvalid_stable : assert (tvalid && tdata == stall_data_r);
      end
    end
  end

endmodule
