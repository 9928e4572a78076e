// MER in dB from the averaged error power, by leading-one detection and a log table.
module sdm_monitor_log
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
  import sdm_monitor_log_pkg::*;
(
    input  logic             i_clk,
    input  logic [ACC_W-1:0] i_power,       // 64 times the mean |e|^2
    input  mod_e             i_modulation,
    output logic [MER_W-1:0] o_mer          // five cycles later
);

  // LEADING ONE
  logic [LOG_OCTAVE_W-1:0] lead;
  logic [LOG_OCTAVE_W-1:0] octave_r;
  logic [ACC_W-1:0] power_r;
  mod_e modulation_0_r;

  always_comb begin
    lead = '0;
    for (int bit_index = 1; bit_index < ACC_W; bit_index++) begin
      if (i_power[bit_index]) lead = LOG_OCTAVE_W'(bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    octave_r <= lead;
    power_r <= i_power;
    modulation_0_r <= i_modulation;
  end

  // NORMALIZE
  logic [LOG_MANTISSA_W-1:0] mantissa_r;
  logic [LOG_OCTAVE_W-1:0] octave_1_r;
  mod_e modulation_1_r;

  always_ff @(posedge i_clk) begin
    mantissa_r <= LOG_MANTISSA_W'((power_r << (LOG_OCTAVE_W'(ACC_W - 1) - octave_r)) >>
                                  (ACC_W - 1 - LOG_MANTISSA_W));
    octave_1_r <= octave_r;
    modulation_1_r <= modulation_0_r;
  end

  // TABLES
  logic [LOG_DB_W-1:0] octave_db_r;
  logic [LOG_DB_W-1:0] mantissa_db_r;
  logic [LOG_DB_W-1:0] reference_2_r;

  always_ff @(posedge i_clk) begin
    octave_db_r   <= log_octave(octave_1_r);
    mantissa_db_r <= log_mantissa(mantissa_r);
    reference_2_r <= mer_reference(modulation_1_r);
  end

  // POWER IN DB
  logic [LOG_DB_W-1:0] power_db_r;
  logic [LOG_DB_W-1:0] reference_3_r;

  always_ff @(posedge i_clk) begin
    power_db_r <= octave_db_r + mantissa_db_r;
    reference_3_r <= reference_2_r;
  end

  // DIFFERENCE, AT LEAST ZERO
  always_ff @(posedge i_clk) begin
    o_mer <= power_db_r > reference_3_r ? '0 : reference_3_r - power_db_r;
  end

endmodule
