// Input stream slave with per-channel sample FIFOs and loss-of-signal detection.
module sdm_ingest
  import sdm_pkg::*;
  import sdm_ingest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // INPUT STREAM
    input  logic            i_s_axis_tvalid,
    output logic            o_s_axis_tready,
    // Bits 15:12 and 31:28 of TDATA carry nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    31:0] i_s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [CH_W-1:0] i_s_axis_tuser,

    // ACTIVE CONFIGURATION
    input logic [NUM_CH-1:0]                  i_active,
    input logic [NUM_CH-1:0]                  i_flush,
    input logic [NUM_CH-1:0][THRESHOLD_W-1:0] i_los_power,
    input logic [NUM_CH-1:0][  TIMEOUT_W-1:0] i_los_timeout,

    // POP SIDE
    output logic         [NUM_CH-1:0] o_nonempty,
    output logic         [NUM_CH-1:0] o_backlog,
    input  logic                      i_pop_valid,
    input  logic         [  CH_W-1:0] i_pop_ch,
    output logic                      o_word_valid,
    output ingest_word_t              o_word,
    output logic                      o_word_par_err,

    // EVENTS AND STATUS
    output logic [NUM_CH-1:0] o_overflow_evt,
    output logic [NUM_CH-1:0] o_los_status,
    output logic [NUM_CH-1:0] o_los_evt
);

  localparam int TDATA_Q_LSB = 16;
  localparam int unsigned NUM_CH_U = NUM_CH;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(FIFO_DEPTH);

  // PER-CHANNEL STATE
  logic [NUM_CH-1:0][COUNT_W-1:0] count_r;
  logic [NUM_CH-1:0][PTR_W-1:0] wr_ptr_r;
  logic [NUM_CH-1:0][PTR_W-1:0] rd_ptr_r;
  logic [NUM_CH-1:0] gap_r;  // a sample was dropped since the last store
  logic [NUM_CH-1:0] los_power_r;
  logic [NUM_CH-1:0][SUM_W-1:0] sum_r;  // block power so far
  logic [NUM_CH-1:0][BLOCK_W-1:0] position_r;  // position of the next sample in its block
  logic [NUM_CH-1:0][TIMEOUT_W-1:0] idle_ticks_r;
  logic [NUM_CH-1:0] los_timeout_r;
  logic [NUM_CH-1:0] heard_r;  // a sample arrived since the channel was added
  logic [NUM_CH-1:0] overflow_evt_r;
  logic [NUM_CH-1:0] los_evt_r;
  logic [TICK_W-1:0] tick_count_r;

  // STAGE 1, INPUT REGISTER
  logic s1_valid_r;
  logic [CH_W-1:0] s1_ch_r;
  adc_sample_t s1_sample_r;

  // STAGE 2, SQUARES
  logic s2_valid_r;
  logic [CH_W-1:0] s2_ch_r;
  adc_sample_t s2_sample_r;
  logic [SQUARE_W-1:0] s2_square_i_r;
  logic [SQUARE_W-1:0] s2_square_q_r;

  // STAGE 3, BLOCK SUM
  logic s3_valid_r;
  logic [CH_W-1:0] s3_ch_r;
  adc_sample_t s3_sample_r;
  logic [POWER_W-1:0] s3_power_r;
  logic [SUM_W-1:0] s3_sum_read_r;
  logic [BLOCK_W-1:0] s3_position_read_r;
  logic s3_position_started_r;  // read position is not the first of a block
  logic s3_forward_r;  // stage 4 holds a write of the same channel
  logic [NUM_CH-1:0] s3_select_r;  // one-hot channel
  logic [THRESHOLD_W-1:0] s3_threshold_r;

  // STAGE 4, THRESHOLD
  logic s4_valid_r;
  logic [CH_W-1:0] s4_ch_r;
  adc_sample_t s4_sample_r;
  logic [SUM_W-1:0] s4_sum_r;
  logic [BLOCK_W-1:0] s4_next_position_r;
  logic s4_block_end_r;
  logic [THRESHOLD_W-1:0] s4_threshold_r;

  // STAGE 5, FIFO WRITE
  logic s5_valid_r;
  logic [CH_W-1:0] s5_ch_r;
  adc_sample_t s5_sample_r;
  logic s5_block_end_r;
  logic s5_below_r;

  // POP PIPELINE
  logic [POP_LATENCY-1:0] pop_valid_r;  // bit k is the pop of k + 1 cycles ago
  ingest_word_t word_r;
  logic word_par_err_r;

  // TREADY
  // The channelizer cannot be stalled, so TREADY is the reset itself and a transfer in the
  // first cycle out of reset is taken.
  assign o_s_axis_tready = i_rst_n;

  // STAGE 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_s_axis_tvalid & i_active[i_s_axis_tuser];
    end
    s1_ch_r       <= i_s_axis_tuser;
    s1_sample_r.i <= $signed(i_s_axis_tdata[ADC_W-1:0]);
    s1_sample_r.q <= $signed(i_s_axis_tdata[TDATA_Q_LSB+:ADC_W]);
  end

  // STAGE 2
  // The sign bit of a square is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*ADC_W-1:0] square_i;
  logic signed [2*ADC_W-1:0] square_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square_i = s1_sample_r.i * s1_sample_r.i;
  assign square_q = s1_sample_r.q * s1_sample_r.q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r & ~i_flush[s1_ch_r];
    end
    s2_ch_r       <= s1_ch_r;
    s2_sample_r   <= s1_sample_r;
    s2_square_i_r <= square_i[SQUARE_W-1:0];
    s2_square_q_r <= square_q[SQUARE_W-1:0];
  end

  // STAGE 3
  // The forward flag and the one-hot channel are decoded a stage early, so that the block
  // sum stage holds only its mux and add.
  logic s3_write;

  assign s3_write = s3_valid_r & ~i_flush[s3_ch_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      s3_forward_r <= 1'b0;
    end else begin
      s3_valid_r   <= s2_valid_r & ~i_flush[s2_ch_r];
      s3_forward_r <= s3_write && s3_ch_r == s2_ch_r;
    end
    s3_ch_r               <= s2_ch_r;
    s3_sample_r           <= s2_sample_r;
    s3_power_r            <= POWER_W'(s2_square_i_r) + POWER_W'(s2_square_q_r);
    s3_sum_read_r         <= sum_r[s2_ch_r];
    s3_position_read_r    <= position_r[s2_ch_r];
    s3_position_started_r <= position_r[s2_ch_r] != '0;
    s3_threshold_r        <= i_los_power[s2_ch_r];
    for (int unsigned ch = 0; ch < NUM_CH_U; ch++) begin
      s3_select_r[ch] <= s2_ch_r == CH_W'(ch);
    end
  end

  // STAGE 4
  // The sample one stage ahead writes its block state at the end of the cycle in which this
  // one read it, so a same-channel pair takes the state from stage 4 instead. A forwarded
  // position is zero exactly when the sample ahead ended its block.
  logic [BLOCK_W-1:0] position;
  logic               started;
  logic [  SUM_W-1:0] sum_base;
  logic [  SUM_W-1:0] block_sum;

  assign position  = s3_forward_r ? s4_next_position_r : s3_position_read_r;
  assign started   = s3_forward_r ? !s4_block_end_r : s3_position_started_r;
  assign sum_base  = (s3_forward_r ? s4_sum_r : s3_sum_read_r) & {SUM_W{started}};
  assign block_sum = sum_base + SUM_W'(s3_power_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_write;
    end
    s4_ch_r            <= s3_ch_r;
    s4_sample_r        <= s3_sample_r;
    s4_sum_r           <= block_sum;
    s4_next_position_r <= position + 1'b1;
    s4_block_end_r     <= &position;
    s4_threshold_r     <= s3_threshold_r;
  end

  // STAGE 5
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r & ~i_flush[s4_ch_r];
    end
    s5_ch_r        <= s4_ch_r;
    s5_sample_r    <= s4_sample_r;
    s5_block_end_r <= s4_block_end_r;
    s5_below_r     <= s4_sum_r[POWER_SHIFT+:THRESHOLD_W] < s4_threshold_r;
  end

  // FIFO WRITE
  // A pop of the same channel in this cycle does not make room, so the write never meets a
  // read of the same word.
  logic                          s5_keep;
  logic                          full;
  logic                          push;
  logic                          drop;
  logic         [RAM_ADDR_W-1:0] write_addr;
  ingest_word_t                  write_word;

  assign s5_keep           = s5_valid_r & ~i_flush[s5_ch_r];
  assign full              = count_r[s5_ch_r] == FULL_COUNT;
  assign push              = s5_keep & i_active[s5_ch_r] & ~full;
  assign drop              = s5_keep & i_active[s5_ch_r] & full;
  assign write_addr        = {s5_ch_r, wr_ptr_r[s5_ch_r]};

  assign write_word.los    = los_power_r[s5_ch_r];
  assign write_word.gap    = gap_r[s5_ch_r];
  assign write_word.sample = s5_sample_r;

  // FIFO READ
  logic         [RAM_ADDR_W-1:0] read_addr;
  ingest_word_t                  read_word;
  logic                          read_par_err;

  assign read_addr = {i_pop_ch, rd_ptr_r[i_pop_ch]};

  sdm_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH($bits(ingest_word_t))
  ) u_fifo_ram (
      .i_clk      (i_clk),
      .i_we       (push),
      .i_waddr    (write_addr),
      .i_wdata    (write_word),
      .i_wpar_flip(1'b0),
      .i_re       (i_pop_valid),
      .i_raddr    (read_addr),
      .o_rdata    (read_word),
      .o_rpar_err (read_par_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_valid_r <= '0;
    end else begin
      pop_valid_r <= {pop_valid_r[POP_LATENCY-2:0], i_pop_valid};
    end
    word_r         <= read_word;
    word_par_err_r <= read_par_err;
  end

  assign o_word_valid   = pop_valid_r[POP_LATENCY-1];
  assign o_word         = word_r;
  assign o_word_par_err = word_par_err_r;

  // TIME BASE
  logic tick;

  assign tick = &tick_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
    end
  end

  // ARRIVALS AND STOPS
  logic [NUM_CH-1:0] arrive;
  logic [NUM_CH-1:0] resume;  // first sample after a stop
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH_U; ch++) begin
      arrive[ch] = s1_valid_r && s1_ch_r == CH_W'(ch);
      resume[ch] = arrive[ch] && heard_r[ch] && i_los_timeout[ch] != '0 &&
          (los_timeout_r[ch] || idle_ticks_r[ch] >= TIMEOUT_W'(STOP_TICKS));
    end
  end

  // CHANNEL STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      gap_r          <= '0;
      los_power_r    <= '0;
      sum_r          <= '0;
      position_r     <= '0;
      idle_ticks_r   <= '0;
      los_timeout_r  <= '0;
      heard_r        <= '0;
      overflow_evt_r <= '0;
      los_evt_r      <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH_U; ch++) begin
        logic push_ch;
        logic pop_ch;
        push_ch = push && s5_ch_r == CH_W'(ch);
        pop_ch  = i_pop_valid && i_pop_ch == CH_W'(ch);

        overflow_evt_r[ch] <= drop && s5_ch_r == CH_W'(ch);
        los_evt_r[ch]      <= 1'b0;

        // FIFO and LOS by power
        if (i_flush[ch]) begin
          count_r[ch]     <= '0;
          wr_ptr_r[ch]    <= '0;
          rd_ptr_r[ch]    <= '0;
          gap_r[ch]       <= 1'b0;
          los_power_r[ch] <= 1'b0;
          sum_r[ch]       <= '0;
          position_r[ch]  <= '0;
        end else begin
          count_r[ch]  <= count_r[ch] + COUNT_W'(push_ch) - COUNT_W'(pop_ch);
          wr_ptr_r[ch] <= wr_ptr_r[ch] + PTR_W'(push_ch);
          rd_ptr_r[ch] <= rd_ptr_r[ch] + PTR_W'(pop_ch);
          // The set wins, because a push in the same cycle is of an earlier sample.
          if ((drop && s5_ch_r == CH_W'(ch)) || resume[ch]) begin
            gap_r[ch] <= 1'b1;
          end else if (push_ch) begin
            gap_r[ch] <= 1'b0;
          end
          if (s5_keep && s5_block_end_r && s5_ch_r == CH_W'(ch)) begin
            los_power_r[ch] <= s5_below_r;
          end
          if (s3_valid_r && s3_select_r[ch]) begin
            sum_r[ch]      <= block_sum;
            position_r[ch] <= position + 1'b1;
          end
        end

        // LOS BY TIMEOUT AND STOPS
        if (i_flush[ch] || !i_active[ch]) begin
          heard_r[ch] <= 1'b0;
        end else if (arrive[ch]) begin
          heard_r[ch] <= 1'b1;
        end
        if (i_flush[ch] || !i_active[ch] || arrive[ch]) begin
          idle_ticks_r[ch]  <= '0;
          los_timeout_r[ch] <= 1'b0;
        end else if (tick && !los_timeout_r[ch]) begin
          if (i_los_timeout[ch] != '0 && idle_ticks_r[ch] >= i_los_timeout[ch]) begin
            los_timeout_r[ch] <= 1'b1;
            los_evt_r[ch]     <= 1'b1;
          end else if (idle_ticks_r[ch] != '1) begin
            idle_ticks_r[ch] <= idle_ticks_r[ch] + 1'b1;
          end
        end
      end
    end
  end

  // STATUS
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH_U; ch++) begin
      o_nonempty[ch] = count_r[ch] != '0;
      o_backlog[ch]  = count_r[ch] > COUNT_W'(1);
    end
  end

  assign o_overflow_evt = overflow_evt_r;
  assign o_los_status   = los_timeout_r;
  assign o_los_evt      = los_evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axis_tready);

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> count_r[i_pop_ch] != '0);

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r[s5_ch_r] < FULL_COUNT);

  a_word_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> ##POP_LATENCY o_word_valid);

  a_forward_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_forward_r == (s4_valid_r && s4_ch_r == s3_ch_r));

  a_select_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> s3_select_r == NUM_CH'(1) << s3_ch_r);

  a_started_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started == (position != '0));

  // Words of every channel numbered as they are written and popped, a drop or a stop since
  // the last write, and the word each pop must return
  int unsigned       push_seq   [NUM_CH];
  int unsigned       pop_seq    [NUM_CH];
  logic [NUM_CH-1:0] dropped;
  ingest_word_t      shadow_word[NUM_CH][FIFO_DEPTH];
  ingest_word_t      expect_word[POP_LATENCY];
  logic              drop_d1;
  logic [  CH_W-1:0] drop_ch_d1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        push_seq[ch] <= 0;
        pop_seq[ch]  <= 0;
      end
      dropped <= '0;
      drop_d1 <= 1'b0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (i_flush[ch]) begin
          push_seq[ch] <= 0;
          pop_seq[ch]  <= 0;
          dropped[ch]  <= 1'b0;
        end else begin
          if (push && s5_ch_r == CH_W'(ch)) begin
            push_seq[ch] <= push_seq[ch] + 1;
            dropped[ch]  <= 1'b0;
            shadow_word[ch][push_seq[ch]%FIFO_DEPTH] <= write_word;
          end else if (drop && s5_ch_r == CH_W'(ch)) begin
            dropped[ch] <= 1'b1;
          end
          if (resume[ch]) dropped[ch] <= 1'b1;
          if (i_pop_valid && i_pop_ch == CH_W'(ch)) pop_seq[ch] <= pop_seq[ch] + 1;
        end
      end
      drop_d1 <= drop;
    end
    drop_ch_d1 <= s5_ch_r;
    expect_word[0] <= shadow_word[i_pop_ch][pop_seq[i_pop_ch]%FIFO_DEPTH];
    for (int stage = 1; stage < POP_LATENCY; stage++) expect_word[stage] <= expect_word[stage-1];
  end

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid |-> o_word == expect_word[POP_LATENCY-1] && !o_word_par_err);

  a_gap_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> write_word.gap == dropped[s5_ch_r]);

  a_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_keep && i_active[s5_ch_r] |-> push != drop);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel_checks
    a_no_duplicate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        COUNT_W'(push_seq[ch] - pop_seq[ch]) == count_r[ch]);

    a_overflow_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_overflow_evt[ch] == (drop_d1 && drop_ch_d1 == CH_W'(ch)));

    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[ch] <= FULL_COUNT);

    a_pointers_match_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_ptr_r[ch] - rd_ptr_r[ch] == count_r[ch][PTR_W-1:0]);
  end
`endif

endmodule
