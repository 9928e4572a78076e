// Output record and status mirror entry of each symbol job, aligned to the recovery decision.
module sdm_symbol_record
  import sdm_pkg::*;
#(
    parameter int Q_AT = 22,
    parameter int A_AT = 25,
    parameter int EQ_STATUS_AT = 35,
    parameter int MON_AT = 39,
    parameter int CAR_AT = 43,
    parameter int REC_AT = 47
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // job, at issue
    input  logic                                             i_job_reinit,
    input  logic                                             i_job_timing_lock,
    // equalizer and slicer
    input  sdm_eq_pkg::cplx_t                                i_q,
    input  sdm_eq_pkg::dec_t                                 i_dec,
    input  sdm_eq_pkg::cplx_t                                i_err,
    input  logic                                             i_eq_dd,
    // monitor, at MON_AT
    input  logic                                             i_mon_cycle_slip,
    input  logic                                             i_mon_quad_jump,
    input  logic                               [  MER_W-1:0] i_mon_mer,
    input  logic                               [        7:0] i_mon_occupancy,
    input  logic                               [       15:0] i_mon_slips,
    input  logic                               [       15:0] i_mon_quad_jumps,
    // carrier, at CAR_AT
    input  logic                                             i_car_valid,
    input  logic                               [   CH_W-1:0] i_car_ch,
    input  logic signed                        [PHASE_W-1:0] i_car_loop_freq,
    input  logic signed                        [PHASE_W-1:0] i_car_coarse_freq,
    input  logic                                             i_car_stats_valid,
    input  sdm_carrier_pkg::carrier_stats_t                  i_car_stats,
    // recovery controller, at REC_AT
    input  logic                                             i_rec_out_valid,
    input  logic                               [   CH_W-1:0] i_rec_out_ch,
    input  logic                                             i_rec_valid,
    input  logic                                             i_rec_gap,
    input  logic                                             i_rec_carrier_lock,
    input  logic                                             i_rec_invalidate,
    input  sdm_recovery_pkg::recovery_status_t               i_rec_status,
    // record and mirror entry, at REC_AT + 1
    output logic                                             o_record_valid,
    output out_record_t                                      o_record,
    output logic                                             o_invalidate,
    output logic                                             o_mirror_we,
    output logic                               [   CH_W-1:0] o_mirror_ch,
    output status_t                                          o_mirror
);

  localparam int RECORD_AT = REC_AT + 1;
  localparam int MERGE_AT = CAR_AT + 4;
  localparam int STATS_W = $bits(sdm_carrier_pkg::carrier_stats_t);

  if (CAR_AT % 2 != 1 || RECORD_AT != CAR_AT + 5) begin : g_stats_offsets
    $error("the statistics store needs CAR_AT odd and REC_AT = CAR_AT + 4");
  end

  // DETECTOR STATISTICS STORE
  // The mirror is written whole on every symbol, but the DET_* words change
  // only when a window ends, so the last window of each channel is kept here.
  // It is read at CAR_AT + 1, written at CAR_AT + 2 and merged at CAR_AT + 4,
  // so a read and a write never meet on the one port.
  logic                                         read_valid_r;
  logic                            [  CH_W-1:0] read_ch_r;
  logic                                         write_valid_r;
  logic                            [  CH_W-1:0] write_ch_r;
  logic                                         update_r;
  sdm_carrier_pkg::carrier_stats_t              new_r;
  sdm_carrier_pkg::carrier_stats_t              rdata;
  logic                                         par_err;
  sdm_carrier_pkg::carrier_stats_t              read_r;
  logic                                         read_par_err_r;
  logic                                         write_update_r;
  sdm_carrier_pkg::carrier_stats_t              write_new_r;
  logic                                         hold_valid_r;
  logic                            [  CH_W-1:0] hold_ch_r;
  logic                                         hold_update_r;
  sdm_carrier_pkg::carrier_stats_t              hold_new_r;
  logic                                         merge_valid_r;
  logic                            [  CH_W-1:0] merge_ch_r;
  logic                                         merge_update_r;
  sdm_carrier_pkg::carrier_stats_t              merge_new_r;
  logic                                         merge_reinit;
  sdm_carrier_pkg::carrier_stats_t              stats_r;
  logic                            [NUM_CH-1:0] known_r;  // written since the last reinit

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      write_valid_r <= 1'b0;
      hold_valid_r  <= 1'b0;
      merge_valid_r <= 1'b0;
    end else begin
      read_valid_r  <= i_car_valid;
      write_valid_r <= read_valid_r;
      hold_valid_r  <= write_valid_r;
      merge_valid_r <= hold_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_ch_r <= i_car_ch;
    write_ch_r <= read_ch_r;
    hold_ch_r <= write_ch_r;
    merge_ch_r <= hold_ch_r;
    update_r <= i_car_stats_valid;
    new_r <= i_car_stats;
    write_update_r <= update_r;
    write_new_r <= new_r;
    hold_update_r <= write_update_r;
    hold_new_r <= write_new_r;
    merge_update_r <= hold_update_r;
    merge_new_r <= hold_new_r;
  end

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH(STATS_W)
  ) u_stats (
      .i_clk      (i_clk),
      .i_en       (read_valid_r || write_valid_r && write_update_r),
      .i_we       (write_valid_r && write_update_r),
      .i_addr     (write_valid_r ? write_ch_r : read_ch_r),
      .i_wdata    (write_new_r),
      .i_wpar_flip(1'b0),
      .o_rdata    (rdata),
      .o_rpar_err (par_err)
  );

  always_ff @(posedge i_clk) begin
    read_r <= rdata;
    read_par_err_r <= par_err;
  end

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(MERGE_AT)
  ) u_reinit_delay (
      .i_clk (i_clk),
      .i_data(i_job_reinit),
      .o_data(merge_reinit)
  );

  // A word with bad parity only loses the status copy, so it reads as zero
  always_ff @(posedge i_clk) begin
    if (merge_update_r) stats_r <= merge_new_r;
    else if (merge_reinit || !known_r[merge_ch_r] || read_par_err_r) stats_r <= '0;
    else stats_r <= read_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (merge_valid_r) begin
      if (merge_update_r) known_r[merge_ch_r] <= 1'b1;
      else if (merge_reinit) known_r[merge_ch_r] <= 1'b0;
    end
  end

  // ALIGNMENT TO RECORD_AT
  sdm_eq_pkg::cplx_t               q_record;
  sdm_eq_pkg::dec_t                dec_record;
  sdm_eq_pkg::cplx_t               err_record;
  logic                            timing_lock_record;
  logic                            eq_dd_record;
  logic                            cycle_slip_record;
  logic                            quad_jump_record;
  logic              [  MER_W-1:0] mer_record;
  logic              [        7:0] occupancy_record;
  logic              [       15:0] slips_record;
  logic              [       15:0] quad_jumps_record;
  logic signed       [PHASE_W-1:0] loop_freq_record;
  logic signed       [PHASE_W-1:0] coarse_freq_record;

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(RECORD_AT)
  ) u_timing_lock_delay (
      .i_clk (i_clk),
      .i_data(i_job_timing_lock),
      .o_data(timing_lock_record)
  );

  sdm_delay #(
      .WIDTH($bits(sdm_eq_pkg::cplx_t)),
      .DEPTH(RECORD_AT - Q_AT)
  ) u_q_delay (
      .i_clk (i_clk),
      .i_data(i_q),
      .o_data(q_record)
  );

  sdm_delay #(
      .WIDTH($bits(sdm_eq_pkg::dec_t) + $bits(sdm_eq_pkg::cplx_t)),
      .DEPTH(RECORD_AT - A_AT)
  ) u_slice_delay (
      .i_clk (i_clk),
      .i_data({i_dec, i_err}),
      .o_data({dec_record, err_record})
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(RECORD_AT - EQ_STATUS_AT)
  ) u_eq_dd_delay (
      .i_clk (i_clk),
      .i_data(i_eq_dd),
      .o_data(eq_dd_record)
  );

  sdm_delay #(
      .WIDTH(2 + MER_W + 8 + 32),
      .DEPTH(RECORD_AT - MON_AT)
  ) u_mon_delay (
      .i_clk(i_clk),
      .i_data({
        i_mon_cycle_slip, i_mon_quad_jump, i_mon_mer, i_mon_occupancy, i_mon_slips, i_mon_quad_jumps
      }),
      .o_data({
        cycle_slip_record,
        quad_jump_record,
        mer_record,
        occupancy_record,
        slips_record,
        quad_jumps_record
      })
  );

  sdm_delay #(
      .WIDTH(2 * PHASE_W),
      .DEPTH(RECORD_AT - CAR_AT)
  ) u_car_delay (
      .i_clk (i_clk),
      .i_data({i_car_loop_freq, i_car_coarse_freq}),
      .o_data({loop_freq_record, coarse_freq_record})
  );

  // RECOVERY DECISION
  logic                                          valid_r;
  logic                                          gap_r;
  logic                                          carrier_lock_r;
  logic                               [CH_W-1:0] ch_r;
  sdm_recovery_pkg::recovery_status_t            status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_record_valid <= 1'b0;
    else o_record_valid <= i_rec_out_valid;
  end

  always_ff @(posedge i_clk) begin
    o_invalidate <= i_rec_invalidate;
    valid_r <= i_rec_valid;
    gap_r <= i_rec_gap;
    carrier_lock_r <= i_rec_carrier_lock;
    ch_r <= i_rec_out_ch;
    status_r <= i_rec_status;
  end

  // RECORD
  always_comb begin
    o_record = '0;
    o_record.quad_jump = quad_jump_record;
    o_record.cycle_slip = cycle_slip_record;
    o_record.gap = gap_r;
    o_record.eq_dd = eq_dd_record;
    o_record.timing_lock = timing_lock_record;
    o_record.carrier_lock = carrier_lock_r;
    o_record.valid = valid_r;
    o_record.ch = ch_r;
    o_record.err_q = err_record.q;
    o_record.err_i = err_record.i;
    o_record.dec_q = dec_record.q;
    o_record.dec_i = dec_record.i;
    o_record.eq_q = q_record.q;
    o_record.eq_i = q_record.i;
  end

  // MIRROR ENTRY
  assign o_mirror_we = o_record_valid;
  assign o_mirror_ch = ch_r;

  always_comb begin
    o_mirror = '0;
    o_mirror.occupancy = occupancy_record;
    o_mirror.restarts = status_r.restarts;
    o_mirror.relocks = status_r.relocks;
    o_mirror.quad_jumps = quad_jumps_record;
    o_mirror.slips = slips_record;
    o_mirror.det_sumsq = 64'(stats_r.squares);
    o_mirror.det_sum = stats_r.total;
    o_mirror.det_active = 32'(stats_r.active);
    o_mirror.det_symbols = 32'(stats_r.symbols);
    o_mirror.loop_freq = loop_freq_record;
    o_mirror.coarse_freq = coarse_freq_record;
    o_mirror.mer = mer_record;
    o_mirror.attempts = status_r.attempts;
    o_mirror.los = status_r.los;
    o_mirror.valid = valid_r;
    o_mirror.eq_dd = eq_dd_record;
    o_mirror.timing_lock = timing_lock_record;
    o_mirror.carrier_lock = carrier_lock_r;
    o_mirror.state = status_r.state;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_merge_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_out_valid == merge_valid_r && (!i_rec_out_valid || i_rec_out_ch == merge_ch_r));

  a_stats_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_valid_r && write_valid_r));
`endif

endmodule
