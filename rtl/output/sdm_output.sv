// Per-channel record hold-back, shared output FIFO and AXI4-Stream master.
module sdm_output
  import sdm_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // records from the last symbol stage, at most one per two-cycle slot
  input  logic                  i_valid,
  input  out_record_t           i_record,
  input  logic                  i_invalidate,  // an event was detected on this record

  // channel removal, empties the channel's hold-back as invalid records
  input  logic [NUM_CH-1:0]     i_remove,
  output logic [NUM_CH-1:0]     o_busy,

  // a restart of the channel is waiting for its copy
  input  logic [NUM_CH-1:0]     i_restart_hold,

  // credits for the symbol scheduler
  output logic [$clog2(OUT_FIFO_DEPTH):0] o_fifo_free,

  output logic                  o_m_axis_tvalid,
  input  logic                  i_m_axis_tready,
  output logic [OUT_TDATA_W-1:0] o_m_axis_tdata
);

  localparam int HOLD_AW = $clog2(NUM_CH * HOLD_DEPTH);
  localparam int SLOT_W = $clog2(HOLD_DEPTH);
  localparam int FIFO_AW = $clog2(OUT_FIFO_DEPTH);
  localparam int HELD_W = $bits(out_record_t) - 8 - CH_W;  // reserved bits and channel are implied
  localparam int FLUSH_MARGIN = 32;  // symbol jobs that can be in flight

  typedef logic [HELD_W-1:0] held_t;

  // The channel comes back from the address and the reserved bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic held_t pack_held(input out_record_t record);
    return held_t'({record.quad_jump, record.cycle_slip, record.gap, record.eq_dd,
                    record.timing_lock, record.carrier_lock, record.valid, record.err_q,
                    record.err_i, record.dec_q, record.dec_i, record.eq_q, record.eq_i});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic out_record_t unpack_held(input held_t held, input logic [CH_W-1:0] ch);
    out_record_t record;
    {record.quad_jump, record.cycle_slip, record.gap, record.eq_dd, record.timing_lock,
     record.carrier_lock, record.valid, record.err_q, record.err_i, record.dec_q, record.dec_i,
     record.eq_q, record.eq_i} = held;
    record.ch = ch;
    record.reserved = '0;
    return record;
  endfunction

  // PER-CHANNEL HOLD-BACK STATE
  logic [SLOT_W-1:0] slot_r        [NUM_CH];  // next ring position
  logic [SLOT_W:0]   fill_r        [NUM_CH];  // records held, saturates at HOLD_DEPTH
  logic [SLOT_W:0]   invalidate_r  [NUM_CH];  // departures still to be marked invalid
  logic [NUM_CH-1:0] flush_r;                 // removal waiting to empty the ring

  // SLOT PHASE
  // Phase 0 reads the departing record, phase 1 writes the arriving one at
  // the same address. A cycle with no arrival on phase 0 is free for a flush.
  logic              phase_r;
  logic              arrive_r;
  logic [CH_W-1:0]   arrive_ch_r;
  held_t             arrive_held_r;
  logic [SLOT_W-1:0] arrive_slot_r;

  logic              flush_any;
  logic [CH_W-1:0]   flush_ch;
  logic              flush_go;
  logic              depart_nxt;
  logic              depart_invalid_nxt;
  logic [CH_W-1:0]   depart_ch_nxt;
  logic [HOLD_AW-1:0] hold_addr;
  logic              hold_en;
  logic              hold_we;
  held_t             hold_rdata;
  logic              hold_par_err;

  // lowest channel waiting for a flush
  always_comb begin
    flush_any = 1'b0;
    flush_ch = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (flush_r[ch]) begin
        flush_any = 1'b1;
        flush_ch = CH_W'(ch);
      end
    end
  end

  // A flush uses no scheduler credit, so it leaves room for every job the
  // symbol pipeline can hold in flight
  assign flush_go = !phase_r && !i_valid && flush_any && fill_r[flush_ch] != '0 &&
                    o_fifo_free > (FIFO_AW + 1)'(FLUSH_MARGIN);

  always_comb begin
    hold_en = 1'b0;
    hold_we = 1'b0;
    hold_addr = '0;
    if (phase_r) begin
      hold_en = arrive_r;
      hold_we = arrive_r;
      hold_addr = {arrive_ch_r, arrive_slot_r};
    end else if (i_valid) begin
      hold_en = 1'b1;
      hold_addr = {i_record.ch, slot_r[i_record.ch]};
    end else if (flush_go) begin
      hold_en = 1'b1;
      hold_addr = {flush_ch, slot_r[flush_ch] - SLOT_W'(fill_r[flush_ch])};
    end
  end

  sdm_ram_1p #(
    .DEPTH(NUM_CH * HOLD_DEPTH),
    .WIDTH(HELD_W)
  ) u_hold (
    .i_clk       (i_clk),
    .i_en        (hold_en),
    .i_we        (hold_we),
    .i_addr      (hold_addr),
    .i_wdata     (arrive_held_r),
    .i_wpar_flip (1'b0),
    .o_rdata     (hold_rdata),
    .o_rpar_err  (hold_par_err)
  );

  // A record departs when its channel's ring is full, or through a flush
  always_comb begin
    depart_nxt = 1'b0;
    depart_invalid_nxt = 1'b0;
    depart_ch_nxt = '0;
    if (!phase_r && i_valid) begin
      depart_nxt = fill_r[i_record.ch] == (SLOT_W + 1)'(HOLD_DEPTH);
      // A record that leaves while a restart waits for its copy leaves invalid, because it
      // would reach the port after the copy
      depart_invalid_nxt = i_invalidate || invalidate_r[i_record.ch] != '0 ||
                           i_restart_hold[i_record.ch];
      depart_ch_nxt = i_record.ch;
    end else if (flush_go) begin
      depart_nxt = 1'b1;
      depart_invalid_nxt = 1'b1;
      depart_ch_nxt = flush_ch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      arrive_r <= 1'b0;
      flush_r <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        slot_r[ch] <= '0;
        fill_r[ch] <= '0;
        invalidate_r[ch] <= '0;
      end
    end else begin
      phase_r <= !phase_r;
      arrive_r <= !phase_r && i_valid;

      if (!phase_r && i_valid) begin
        slot_r[i_record.ch] <= slot_r[i_record.ch] + SLOT_W'(1);
        if (fill_r[i_record.ch] != (SLOT_W + 1)'(HOLD_DEPTH)) begin
          fill_r[i_record.ch] <= fill_r[i_record.ch] + (SLOT_W + 1)'(1);
        end
        // Only the records held now leave invalid. Before the ring has
        // filled that is fewer than HOLD_DEPTH.
        if (i_invalidate) begin
          invalidate_r[i_record.ch] <= depart_nxt ? (SLOT_W + 1)'(HOLD_DEPTH)
                                                  : fill_r[i_record.ch] + (SLOT_W + 1)'(1);
        end else if (depart_nxt && invalidate_r[i_record.ch] != '0) begin
          invalidate_r[i_record.ch] <= invalidate_r[i_record.ch] - (SLOT_W + 1)'(1);
        end
      end

      if (flush_go) begin
        fill_r[flush_ch] <= fill_r[flush_ch] - (SLOT_W + 1)'(1);
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (i_remove[ch]) begin
          flush_r[ch] <= 1'b1;
          invalidate_r[ch] <= '0;
        end else if (flush_r[ch] && fill_r[ch] == '0) begin
          flush_r[ch] <= 1'b0;
          slot_r[ch] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!phase_r && i_valid) begin
      arrive_ch_r <= i_record.ch;
      arrive_slot_r <= slot_r[i_record.ch];
      arrive_held_r <= pack_held(i_record);
    end
  end

  assign o_busy = flush_r;

  // DEPARTURES, ALIGNED WITH THE HOLD-BACK READ
  logic [1:0]        depart_pipe_r;
  logic [CH_W-1:0]   depart_ch_pipe_r   [2];
  logic [1:0]        depart_inv_pipe_r;
  logic              push;
  out_record_t       push_record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depart_pipe_r <= '0;
    end else begin
      depart_pipe_r <= {depart_pipe_r[0], depart_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    depart_ch_pipe_r[0] <= depart_ch_nxt;
    depart_ch_pipe_r[1] <= depart_ch_pipe_r[0];
    depart_inv_pipe_r <= {depart_inv_pipe_r[0], depart_invalid_nxt};
  end

  // A held word with bad parity leaves invalid
  always_comb begin
    push = depart_pipe_r[1];
    push_record = unpack_held(hold_rdata, depart_ch_pipe_r[1]);
    if (depart_inv_pipe_r[1] || hold_par_err) push_record.valid = 1'b0;
  end

  // OUTPUT FIFO
  // Credits count words in the RAM, words on their way to the skid stage and
  // records already committed by the schedulers downstream of the hold-back.
  logic [FIFO_AW-1:0] wptr_r;
  logic [FIFO_AW-1:0] rptr_r;
  logic [FIFO_AW:0]   count_r;
  logic               pop;
  logic [1:0]         pop_pipe_r;
  logic [1:0]         skid_count_r;
  logic [OUT_TDATA_W-1:0] fifo_rdata;
  logic               fifo_par_err;
  logic [OUT_TDATA_W-1:0] skid_r [2];
  logic               take;

  assign take = o_m_axis_tvalid && i_m_axis_tready;

  // pop when the skid stage will have room for the word two cycles later
  assign pop = (count_r != '0) &&
               ((3'(skid_count_r) + 3'(pop_pipe_r[0]) + 3'(pop_pipe_r[1])) - 3'(take) < 3'd2);

  sdm_ram_1r1w #(
    .DEPTH(OUT_FIFO_DEPTH),
    .WIDTH(OUT_TDATA_W)
  ) u_fifo (
    .i_clk       (i_clk),
    .i_we        (push),
    .i_waddr     (wptr_r),
    .i_wdata     (push_record),
    .i_wpar_flip (1'b0),
    .i_re        (pop),
    .i_raddr     (rptr_r),
    .o_rdata     (fifo_rdata),
    .o_rpar_err  (fifo_par_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
      rptr_r <= '0;
      count_r <= '0;
      pop_pipe_r <= '0;
    end else begin
      if (push) wptr_r <= wptr_r + FIFO_AW'(1);
      if (pop) rptr_r <= rptr_r + FIFO_AW'(1);
      count_r <= count_r + (FIFO_AW + 1)'(push) - (FIFO_AW + 1)'(pop);
      pop_pipe_r <= {pop_pipe_r[0], pop};
    end
  end

  // SKID STAGE, TWO ENTRIES
  logic [OUT_TDATA_W-1:0] arriving;

  always_comb begin
    arriving = fifo_rdata;
    // the output FIFO has no recovery path, so a bad word leaves invalid
    if (fifo_par_err) arriving[81] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_count_r <= '0;
    end else begin
      skid_count_r <= skid_count_r - 2'(take) + 2'(pop_pipe_r[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    case ({take, pop_pipe_r[1]})
      2'b01: skid_r[skid_count_r[0]] <= arriving;
      2'b10: skid_r[0] <= skid_r[1];
      2'b11: begin
        if (skid_count_r == 2'd1) begin
          skid_r[0] <= arriving;
        end else begin
          skid_r[0] <= skid_r[1];
          skid_r[1] <= arriving;
        end
      end
      default: ;
    endcase
  end

  // Reset masks TVALID in its first cycle, before the count has cleared
  assign o_m_axis_tvalid = skid_count_r != '0 && i_rst_n;
  assign o_m_axis_tdata = skid_r[0];

  // Departures count against the free space from the cycle after their arrival
  assign o_fifo_free = (FIFO_AW + 1)'(OUT_FIFO_DEPTH) - count_r -
                       (FIFO_AW + 1)'(depart_pipe_r[0]) - (FIFO_AW + 1)'(depart_pipe_r[1]);

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> count_r != (FIFO_AW + 1)'(OUT_FIFO_DEPTH) || pop);
  a_tvalid_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid && !i_m_axis_tready |=> !i_rst_n || o_m_axis_tvalid && $stable(o_m_axis_tdata));
  a_no_tvalid_in_reset: assert property (@(posedge i_clk)
    !i_rst_n |-> !o_m_axis_tvalid);
  a_one_per_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !phase_r);
  a_skid_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_count_r <= 2'd2);
  a_no_arrival_while_flushing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !flush_r[i_record.ch]);

  // Every record held when an event is detected leaves invalid, and no more
  a_invalidate_all_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !phase_r && i_valid && i_invalidate && !i_remove[i_record.ch] |=>
    invalidate_r[$past(i_record.ch)] == fill_r[$past(i_record.ch)]);

  // Shadow counts of records and words, for the accounting checks below
  logic [31:0] arrivals_sim [NUM_CH];
  logic [31:0] pushes_sim   [NUM_CH];
  logic [31:0] words_in_sim;
  logic [31:0] words_out_sim;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        arrivals_sim[ch] <= '0;
        pushes_sim[ch] <= '0;
      end
      words_in_sim <= '0;
      words_out_sim <= '0;
    end else begin
      if (!phase_r && i_valid) arrivals_sim[i_record.ch] <= arrivals_sim[i_record.ch] + 1;
      if (push) pushes_sim[push_record.ch] <= pushes_sim[push_record.ch] + 1;
      words_in_sim <= words_in_sim + 32'(push);
      words_out_sim <= words_out_sim + 32'(take);
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel_checks
    a_invalidate_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      invalidate_r[ch] <= fill_r[ch]);
    // A record is held, on its way to the FIFO or pushed, exactly once
    a_holdback_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrivals_sim[ch] - pushes_sim[ch] == 32'(fill_r[ch]) +
      32'(depart_pipe_r[0] && depart_ch_pipe_r[0] == CH_W'(ch)) +
      32'(depart_pipe_r[1] && depart_ch_pipe_r[1] == CH_W'(ch)));
  end

  // A word is in the FIFO, on its way to the skid stage or in it, exactly once
  a_fifo_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    words_in_sim - words_out_sim == 32'(count_r) + 32'(pop_pipe_r[0]) + 32'(pop_pipe_r[1]) +
    32'(skid_count_r));
`endif

endmodule
