// Testbench of the monitor, driven by a job file and logging every result.
module tb_monitor #(
    parameter int QUALIFY_FLOOR = sdm_pkg::QUALIFY_FLOOR_DEFAULT
);
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;

  localparam int CTRL_OFFSET = CTRL_OFFSET_DEFAULT;
  localparam int A_OFFSET = A_OFFSET_DEFAULT;
  localparam int PHASE_OFFSET = PHASE_OFFSET_DEFAULT;
  localparam int RING = 64;

  logic clk = 1'b0;
  logic rst_n;
  logic job_valid;
  logic [CH_W-1:0] job_ch;
  logic job_reinit;
  logic runaway;
  state_e state;
  monitor_cfg_t cfg;
  hit_detect_t hit_detect;
  logic inject_arm;
  logic [CH_W-1:0] inject_ch;
  logic inject_done;
  logic signed [DEC_W-1:0] dec_i;
  logic signed [DEC_W-1:0] dec_q;
  logic signed [ERR_W-1:0] err_i;
  logic signed [ERR_W-1:0] err_q;
  logic [PHASE_W-1:0] phase;
  logic signed [PHASE_W-1:0] loop_freq;
  logic out_valid;
  logic [CH_W-1:0] out_ch;
  logic [MER_W-1:0] mer;
  logic qualified;
  logic mer_ok;
  logic mer_low;
  logic lock_pass;
  logic lock_fail;
  logic [7:0] occupancy;
  logic occ_update;
  logic [NUM_EVT-1:0] events;
  logic [SLIP_COUNT_W-1:0] slips;
  logic [SLIP_COUNT_W-1:0] quad_jumps;

  always #1 clk = ~clk;

  sdm_monitor #(
      .CTRL_OFFSET  (CTRL_OFFSET),
      .A_OFFSET     (A_OFFSET),
      .PHASE_OFFSET (PHASE_OFFSET),
      .QUALIFY_FLOOR(QUALIFY_FLOOR)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_valid  (job_valid),
      .i_job_ch     (job_ch),
      .i_job_reinit (job_reinit),
      .i_runaway    (runaway),
      .i_state      (state),
      .i_cfg        (cfg),
      .i_hit_detect (hit_detect),
      .i_inject_arm (inject_arm),
      .i_inject_ch  (inject_ch),
      .o_inject_done(inject_done),
      .i_dec_i      (dec_i),
      .i_dec_q      (dec_q),
      .i_err_i      (err_i),
      .i_err_q      (err_q),
      .i_phase      (phase),
      .i_loop_freq  (loop_freq),
      .o_valid      (out_valid),
      .o_ch         (out_ch),
      .o_mer        (mer),
      .o_qualified  (qualified),
      .o_lock_pass  (lock_pass),
      .o_lock_fail  (lock_fail),
      .o_mer_ok     (mer_ok),
      .o_mer_low    (mer_low),
      .o_occupancy  (occupancy),
      .o_occ_update (occ_update),
      .o_events     (events),
      .o_slips      (slips),
      .o_quad_jumps (quad_jumps)
  );

  // INPUTS WAITING FOR THEIR OFFSET
  typedef struct packed {
    state_e state;
    monitor_cfg_t cfg;
    hit_detect_t hit;
  } ctrl_t;

  typedef struct packed {
    logic signed [DEC_W-1:0] dec_i;
    logic signed [DEC_W-1:0] dec_q;
    logic signed [ERR_W-1:0] err_i;
    logic signed [ERR_W-1:0] err_q;
  } slicer_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] freq;
  } carrier_t;

  ctrl_t ctrl_ring[RING];
  slicer_t slicer_ring[RING];
  carrier_t carrier_ring[RING];

  initial begin
    string jobs_path;
    string log_path;
    int jobs_file;
    int log_file;
    int cycle;
    int fields;
    int max_cycles;
    int idle;
    int next_cycle;
    int slot;
    int jobs_read;
    logic [31:0] word[19];
    logic more;
    logic drop_arm;

    if (!$value$plusargs("jobs=%s", jobs_path) || !$value$plusargs("log=%s", log_path)) begin
      $display("FAIL: +jobs= and +log= are needed");
      $fatal(1);
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    $display("tb_monitor: QUALIFY_FLOOR %0d", QUALIFY_FLOOR);
    jobs_file = $fopen(jobs_path, "r");
    log_file  = $fopen(log_path, "w");
    if (jobs_file == 0 || log_file == 0) begin
      $display("FAIL: cannot open %s or %s", jobs_path, log_path);
      $fatal(1);
    end

    rst_n = 1'b0;
    job_valid = 1'b0;
    job_ch = '0;
    job_reinit = 1'b0;
    runaway = 1'b0;
    inject_arm = 1'b0;
    inject_ch = '0;
    for (int index = 0; index < RING; index++) begin
      ctrl_ring[index] = '0;
      slicer_ring[index] = '0;
      carrier_ring[index] = '0;
    end
    state = ST_INIT;
    cfg = '0;
    hit_detect = '0;
    {dec_i, dec_q, err_i, err_q} = '0;
    phase = '0;
    loop_freq = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // The first line of the job file is read ahead.
    more = 1'b1;
    jobs_read = 0;
    fields = $fscanf(
        jobs_file,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        word[0],
        word[1],
        word[2],
        word[3],
        word[4],
        word[5],
        word[6],
        word[7],
        word[8],
        word[9],
        word[10],
        word[11],
        word[12],
        word[13],
        word[14],
        word[15],
        word[16],
        word[17],
        word[18]
    );
    if (fields != 19) more = 1'b0;

    cycle = 0;
    idle = 0;
    drop_arm = 1'b0;
    while (idle < 64) begin
      @(negedge clk);
      // The register clears ARM on the edge after the done pulse.
      if (drop_arm) inject_arm = 1'b0;
      drop_arm = 1'b0;
      if (out_valid) begin
        $fdisplay(log_file, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, out_ch,
                  mer, qualified, occupancy, occ_update, events, slips, quad_jumps, mer_ok,
                  mer_low, lock_pass, lock_fail);
      end
      if (inject_done) begin
        $fdisplay(log_file, "I %0d", cycle);
        drop_arm = 1'b1;
      end

      job_valid = 1'b0;
      runaway = 1'b0;
      next_cycle = more ? int'(word[0]) : -1;
      if (more && next_cycle < cycle) begin
        $display("FAIL: job file out of order at cycle %0d", cycle);
        $fatal(1);
      end
      if (more && next_cycle == cycle) begin
        job_valid = 1'b1;
        job_ch = word[1][CH_W-1:0];
        job_reinit = word[2][0];
        runaway = word[3][0];
        if (word[18][0]) begin
          inject_arm = 1'b1;
          inject_ch  = word[1][CH_W-1:0];
        end
        slot = (cycle + CTRL_OFFSET) % RING;
        ctrl_ring[slot].state = state_e'(word[4][2:0]);
        ctrl_ring[slot].cfg.modulation = mod_e'(word[5][2:0]);
        ctrl_ring[slot].cfg.mer_lock = word[6][15:0];
        ctrl_ring[slot].cfg.mer_loss = word[7][15:0];
        ctrl_ring[slot].cfg.dwell = word[8][15:0];
        ctrl_ring[slot].cfg.occ_radius = word[9][7:0];
        ctrl_ring[slot].cfg.occ_thresh = word[10][7:0];
        ctrl_ring[slot].hit = word[11][19:0];
        slot = (cycle + A_OFFSET) % RING;
        slicer_ring[slot].dec_i = word[12][DEC_W-1:0];
        slicer_ring[slot].dec_q = word[13][DEC_W-1:0];
        slicer_ring[slot].err_i = word[14][ERR_W-1:0];
        slicer_ring[slot].err_q = word[15][ERR_W-1:0];
        slot = (cycle + PHASE_OFFSET) % RING;
        carrier_ring[slot].phase = word[16];
        carrier_ring[slot].freq = word[17];
        jobs_read++;
        fields = $fscanf(
            jobs_file,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
            word[0],
            word[1],
            word[2],
            word[3],
            word[4],
            word[5],
            word[6],
            word[7],
            word[8],
            word[9],
            word[10],
            word[11],
            word[12],
            word[13],
            word[14],
            word[15],
            word[16],
            word[17],
            word[18]
        );
        if (fields != 19) more = 1'b0;
      end

      // Inputs between jobs carry junk, which the unit must ignore.
      slot = cycle % RING;
      state = ctrl_ring[slot].state;
      cfg = ctrl_ring[slot].cfg;
      hit_detect = ctrl_ring[slot].hit;
      {dec_i, dec_q, err_i, err_q} = slicer_ring[slot];
      {phase, loop_freq} = carrier_ring[slot];
      ctrl_ring[slot] = $urandom();
      slicer_ring[slot] = {$urandom(), $urandom()};
      carrier_ring[slot] = {$urandom(), $urandom()};

      if (!more) idle++;
      cycle++;
      if (cycle > max_cycles) begin
        $display("FAIL: watchdog at cycle %0d", cycle);
        $fatal(1);
      end
    end
    $fclose(log_file);
    $display("tb_monitor: %0d jobs over %0d cycles", jobs_read, cycle);
    $finish;
  end

endmodule
