// Conditional polar-decision phase detector with ring-class weights.
module sdm_cpd_detector
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed   [DATA_W-1:0] i_q_i,
    input  logic signed   [DATA_W-1:0] i_q_q,
    input  mod_e                       i_mod,
    input  ring_weights_t              i_weights,
    output logic                       o_valid,
    output logic                       o_active,
    output logic signed   [PERR_W-1:0] o_err
);

  localparam int LATENCY = 6;
  localparam int MAG_W = DATA_W + 1;  // |-32768| needs the extra bit
  localparam int CELL_SHIFT = 8;  // a quarter of the level spacing
  localparam int RAW_CELL_W = MAG_W - CELL_SHIFT;

  logic [LATENCY-1:0] valid_r;

  // INPUT REGISTERS
  logic signed [DATA_W-1:0] q_i_r;
  logic signed [DATA_W-1:0] q_q_r;
  mod_e mod_r;
  ring_weights_t weights_r;

  always_ff @(posedge i_clk) begin
    q_i_r     <= i_q_i;
    q_q_r     <= i_q_q;
    mod_r     <= i_mod;
    weights_r <= i_weights;
  end

  // MAGNITUDES AND CELLS
  function automatic logic [RAW_CELL_W-1:0] cell_of(logic signed [DATA_W-1:0] value);
    logic [MAG_W-1:0] magnitude;
    magnitude = value[DATA_W-1] ? MAG_W'(-MAG_W'(value)) : MAG_W'(value);
    return RAW_CELL_W'(magnitude >> CELL_SHIFT);
  endfunction

  logic [RAW_CELL_W-1:0] cell_i_r;
  logic [RAW_CELL_W-1:0] cell_q_r;
  logic flip_cell_r;
  mod_e mod_cell_r;
  ring_weights_t weights_cell_r;

  always_ff @(posedge i_clk) begin
    cell_i_r       <= cell_of(q_i_r);
    cell_q_r       <= cell_of(q_q_r);
    flip_cell_r    <= q_i_r[DATA_W-1] ^ q_q_r[DATA_W-1];
    mod_cell_r     <= mod_r;
    weights_cell_r <= weights_r;
  end

  // SATURATION AND OCTANT FOLD
  // The swap is decided on the unsaturated cells. Where saturation makes
  // the two equal the cell is on the diagonal, which has no entry anyway.
  logic [CPD_CELL_W-1:0] limit;
  logic swap;
  logic [CPD_CELL_W-1:0] cell_i_sat;
  logic [CPD_CELL_W-1:0] cell_q_sat;
  logic [CPD_CELL_W-1:0] u_r;
  logic [CPD_CELL_W-1:0] v_r;
  logic flip_fold_r;
  mod_e mod_fold_r;
  ring_weights_t weights_fold_r;

  always_comb begin
    limit = cpd_limit(mod_cell_r);
    swap = cell_q_r > cell_i_r;
    cell_i_sat = cell_i_r > RAW_CELL_W'(limit) ? limit : CPD_CELL_W'(cell_i_r);
    cell_q_sat = cell_q_r > RAW_CELL_W'(limit) ? limit : CPD_CELL_W'(cell_q_r);
  end

  always_ff @(posedge i_clk) begin
    u_r            <= swap ? cell_q_sat : cell_i_sat;
    v_r            <= swap ? cell_i_sat : cell_q_sat;
    flip_fold_r    <= flip_cell_r ^ swap;
    mod_fold_r     <= mod_cell_r;
    weights_fold_r <= weights_cell_r;
  end

  // TABLE READ
  cpd_entry_t entry;
  cpd_entry_t entry_r;
  logic flip_entry_r;
  ring_weights_t weights_entry_r;

  sdm_cpd_rom u_rom (
      .i_index({mod_fold_r, u_r, v_r}),
      .o_entry(entry)
  );

  always_ff @(posedge i_clk) begin
    entry_r         <= entry;
    flip_entry_r    <= flip_fold_r;
    weights_entry_r <= weights_fold_r;
  end

  // RING WEIGHT AND SIGN
  logic [RING_WEIGHT_W-1:0] weight_r;
  logic active_r;
  logic negative_r;

  always_ff @(posedge i_clk) begin
    weight_r   <= weights_entry_r[entry_r.ring_class];
    active_r   <= entry_r.active && weights_entry_r[entry_r.ring_class] != '0;
    negative_r <= entry_r.negative ^ flip_entry_r;
  end

  // OUTPUT
  logic signed [PERR_W-1:0] magnitude;

  assign magnitude = PERR_W'(weight_r) <<< CPD_ONE_SHIFT;

  always_ff @(posedge i_clk) begin
    o_active <= active_r;
    if (!active_r) begin
      o_err <= '0;
    end else begin
      o_err <= negative_r ? -magnitude : magnitude;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

`ifndef SYNTHESIS
  idle_output_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_active |-> o_err == '0);
  fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);
  weight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_err <= 16'sd15360 && o_err >= -16'sd15360);
`endif

endmodule
