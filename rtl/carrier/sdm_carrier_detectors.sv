// Phase detectors of the carrier unit and the selection of one per job.
module sdm_carrier_detectors
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter int SLICER_LATENCY = SLICER_LATENCY_DEFAULT
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // job, at A and one cycle later
    input  logic                     i_valid,
    input  logic                     i_valid_late,
    input  det_set_t                 i_set,
    // slicer input, at A - SLICER_LATENCY
    input  logic signed [DATA_W-1:0] i_q_i,
    input  logic signed [DATA_W-1:0] i_q_q,
    // decision, at A
    input  logic signed [ DEC_W-1:0] i_dec_i,
    input  logic signed [ DEC_W-1:0] i_dec_q,
    // selected output, at A + 7
    output logic                     o_valid,
    output logic                     o_active,
    output logic signed [PERR_W-1:0] o_err
);

  localparam int PD_LATENCY = 5;
  localparam int DD_LATENCY = 6;

  // SLICER INPUT AT A
  logic signed [DATA_W-1:0] q_i;
  logic signed [DATA_W-1:0] q_q;
  logic [2 * DATA_W-1:0] q_delay_data;

  sdm_delay #(
      .WIDTH(2 * DATA_W),
      .DEPTH(SLICER_LATENCY)
  ) u_q_delay (
      .i_clk (i_clk),
      .i_data({i_q_q, i_q_i}),
      .o_data(q_delay_data)
  );

  assign {q_q, q_i} = q_delay_data;

  // POLARITY DECISION, ONE CYCLE LATE
  logic signed [DATA_W-1:0] q_pd_i;
  logic signed [DATA_W-1:0] q_pd_q;
  logic [TAU_W-1:0] tau_pd;
  mod_e mod_pd;
  logic pd_valid;
  logic pd_active;
  logic signed [PERR_W-1:0] pd_err;
  logic [2 * DATA_W + TAU_W + $bits(mod_e)-1:0] pd_in_delay_data;

  sdm_delay #(
      .WIDTH(2 * DATA_W + TAU_W + $bits(mod_e)),
      .DEPTH(DD_LATENCY - PD_LATENCY)
  ) u_pd_in_delay (
      .i_clk (i_clk),
      .i_data({q_q, q_i, i_set.tau, i_set.modulation}),
      .o_data(pd_in_delay_data)
  );

  assign {q_pd_q, q_pd_i, tau_pd, mod_pd} = pd_in_delay_data;

  sdm_pd_detector u_pd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid_late),
      .i_q_i   (q_pd_i),
      .i_q_q   (q_pd_q),
      .i_tau   (tau_pd),
      .i_mod   (mod_pd),
      .o_valid (pd_valid),
      .o_active(pd_active),
      .o_err   (pd_err)
  );

  // CONDITIONAL POLAR DECISION
  logic cpd_valid;
  logic cpd_active;
  logic signed [PERR_W-1:0] cpd_err;

  sdm_cpd_detector u_cpd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_q_i    (q_i),
      .i_q_q    (q_q),
      .i_mod    (i_set.modulation),
      .i_weights(i_set.ring_weight),
      .o_valid  (cpd_valid),
      .o_active (cpd_active),
      .o_err    (cpd_err)
  );

  // DECISION DIRECTED
  logic dd_valid;
  logic signed [PERR_W-1:0] dd_err;

  sdm_dd_detector u_dd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_q_i  (q_i),
      .i_q_q  (q_q),
      .i_dec_i(i_dec_i),
      .i_dec_q(i_dec_q),
      .i_mod  (i_set.modulation),
      .o_valid(dd_valid),
      .o_err  (dd_err)
  );

  // SELECTION
  logic [$bits(det_e)-1:0] detector;

  sdm_delay #(
      .WIDTH($bits(det_e)),
      .DEPTH(DD_LATENCY)
  ) u_select_delay (
      .i_clk (i_clk),
      .i_data(i_set.detector),
      .o_data(detector)
  );

  always_ff @(posedge i_clk) begin
    case (det_e'(detector))
      DET_DD: begin
        o_err    <= dd_err;
        o_active <= 1'b1;
      end
      DET_CPD: begin
        o_err    <= cpd_err;
        o_active <= cpd_active;
      end
      default: begin
        o_err    <= pd_err;
        o_active <= pd_active;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= dd_valid;
    end
  end

`ifndef SYNTHESIS
  detector_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pd_valid == dd_valid && cpd_valid == dd_valid);
`endif

endmodule
