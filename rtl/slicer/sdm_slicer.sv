// Hard decision and error for every constellation on the common grid.
module sdm_slicer
  import sdm_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  mod_e                     i_mod,
    input  logic signed [DATA_W-1:0] i_q_i,
    input  logic signed [DATA_W-1:0] i_q_q,
    input  logic        [ TAG_W-1:0] i_tag,
    output logic                     o_valid,
    output logic        [ TAG_W-1:0] o_tag,
    output logic signed [ DEC_W-1:0] o_dec_i,
    output logic signed [ DEC_W-1:0] o_dec_q,
    output logic signed [ ERR_W-1:0] o_err_i,
    output logic signed [ ERR_W-1:0] o_err_q
);

  localparam int LEVEL_W = DEC_W + 1;  // odd level before the clamp, -63 to +63
  localparam int MAG_W = DATA_W + 1;
  localparam int BIN_SHIFT = LEVEL_SHIFT + 1;  // one level spacing

  // Outer level of each modulation, QPSK to 1024-QAM
  localparam logic signed [LEVEL_W-1:0] OUTER_LEVEL[8] = '{
      7'sd1,
      7'sd3,
      7'sd5,
      7'sd7,
      7'sd11,
      7'sd15,
      7'sd23,
      7'sd31
  };

  // Largest level kept on both axes of a cross constellation, 0 for a square one
  localparam logic [DEC_W-1:0] CORNER_LEVEL[8] = '{6'd0, 6'd0, 6'd3, 6'd0, 6'd7, 6'd0, 6'd15, 6'd0};

  function automatic logic signed [LEVEL_W-1:0] outer_level(mod_e modulation);
    return OUTER_LEVEL[modulation];
  endfunction

  function automatic logic [DEC_W-1:0] corner_level(mod_e modulation);
    return CORNER_LEVEL[modulation];
  endfunction

  function automatic logic signed [DEC_W-1:0] clamp_level(input logic [DATA_W-BIN_SHIFT-1:0] bin,
                                                          input logic signed [LEVEL_W-1:0] outer);
    logic signed [LEVEL_W-1:0] level;
    logic signed [DEC_W-1:0] clamped;
    level = $signed({bin, 1'b1});
    if (level > outer) begin
      clamped = DEC_W'(outer);
    end else if (level < -outer) begin
      clamped = DEC_W'(-outer);
    end else begin
      clamped = DEC_W'(level);
    end
    return clamped;
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [DATA_W-1:0] q);
    logic signed [MAG_W-1:0] wide;
    wide = MAG_W'(q);
    return unsigned'(q < 0 ? -wide : wide);
  endfunction

  // VALID PIPELINE
  logic [3:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:1], i_valid};
    end
  end

  // CYCLE 0, PER-AXIS LEVELS
  logic signed [DATA_W-1:0] q_i_r[1:2];
  logic signed [DATA_W-1:0] q_q_r[1:2];
  logic [TAG_W-1:0] tag_r[1:3];
  logic signed [DEC_W-1:0] level_i1_r;
  logic signed [DEC_W-1:0] level_q1_r;
  logic [MAG_W-1:0] mag_i1_r;
  logic [MAG_W-1:0] mag_q1_r;
  logic [DEC_W-1:0] corner1_r;

  always_ff @(posedge i_clk) begin
    q_i_r[1]   <= i_q_i;
    q_q_r[1]   <= i_q_q;
    tag_r[1]   <= i_tag;
    level_i1_r <= clamp_level(i_q_i[DATA_W-1:BIN_SHIFT], outer_level(i_mod));
    level_q1_r <= clamp_level(i_q_q[DATA_W-1:BIN_SHIFT], outer_level(i_mod));
    mag_i1_r   <= magnitude(i_q_i);
    mag_q1_r   <= magnitude(i_q_q);
    corner1_r  <= corner_level(i_mod);
  end

  // CYCLE 1, CORNER MOVE
  logic in_corner1;
  logic move_i1;
  logic signed [DEC_W-1:0] dec_i2_r;
  logic signed [DEC_W-1:0] dec_q2_r;

  always_comb begin
    in_corner1 = corner1_r != '0 &&
        (level_i1_r > $signed(corner1_r) || level_i1_r < -$signed(corner1_r)) &&
        (level_q1_r > $signed(corner1_r) || level_q1_r < -$signed(corner1_r));
    move_i1 = mag_i1_r < mag_q1_r || (mag_i1_r == mag_q1_r && q_i_r[1] < 0);
  end

  always_ff @(posedge i_clk) begin
    q_i_r[2] <= q_i_r[1];
    q_q_r[2] <= q_q_r[1];
    tag_r[2] <= tag_r[1];
    dec_i2_r <= level_i1_r;
    dec_q2_r <= level_q1_r;
    if (in_corner1 && move_i1) begin
      dec_i2_r <= level_i1_r < 0 ? -$signed(corner1_r) : $signed(corner1_r);
    end
    if (in_corner1 && !move_i1) begin
      dec_q2_r <= level_q1_r < 0 ? -$signed(corner1_r) : $signed(corner1_r);
    end
  end

  // CYCLE 2, ERROR
  localparam int DIFF_W = DATA_W + 1;
  localparam logic signed [DIFF_W-1:0] ERR_MAX = (1 <<< (ERR_W - 1)) - 1;
  localparam logic signed [DIFF_W-1:0] ERR_MIN = -(1 <<< (ERR_W - 1));

  function automatic logic signed [ERR_W-1:0] error(input logic signed [DATA_W-1:0] q,
                                                    input logic signed [DEC_W-1:0] level);
    logic signed [DIFF_W-1:0] diff;
    logic signed [ERR_W-1:0] limited;
    diff = DIFF_W'(q) - (DIFF_W'(level) <<< LEVEL_SHIFT);
    if (diff > ERR_MAX) begin
      limited = ERR_MAX[ERR_W-1:0];
    end else if (diff < ERR_MIN) begin
      limited = $signed(ERR_MIN[ERR_W-1:0]);
    end else begin
      limited = $signed(diff[ERR_W-1:0]);
    end
    return limited;
  endfunction

  always_ff @(posedge i_clk) begin
    tag_r[3] <= tag_r[2];
    o_dec_i  <= dec_i2_r;
    o_dec_q  <= dec_q2_r;
    o_err_i  <= error(q_i_r[2], dec_i2_r);
    o_err_q  <= error(q_q_r[2], dec_q2_r);
  end

  assign o_valid = valid_r[3];
  assign o_tag   = tag_r[3];

  // ASSERTIONS
`ifndef SYNTHESIS
  mod_e mod_r[1:3];

  always_ff @(posedge i_clk) begin
    mod_r[1] <= i_mod;
    mod_r[2] <= mod_r[1];
    mod_r[3] <= mod_r[2];
  end

  a_odd_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_dec_i[0] && o_dec_q[0]);

  a_within_outer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> LEVEL_W'(o_dec_i) <= outer_level(
      mod_r[3]
  ) && LEVEL_W'(o_dec_i) >= -outer_level(
      mod_r[3]
  ) && LEVEL_W'(o_dec_q) <= outer_level(
      mod_r[3]
  ) && LEVEL_W'(o_dec_q) >= -outer_level(
      mod_r[3]
  ));

  a_no_corner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && corner_level(
      mod_r[3]
  ) != '0 |-> (o_dec_i <= $signed(
      corner_level(mod_r[3])
  ) && o_dec_i >= -$signed(
      corner_level(mod_r[3])
  )) || (o_dec_q <= $signed(
      corner_level(mod_r[3])
  ) && o_dec_q >= -$signed(
      corner_level(mod_r[3])
  )));
`endif

endmodule
