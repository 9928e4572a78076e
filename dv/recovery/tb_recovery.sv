// Testbench that replays a slot file through the recovery controller and logs every output.
module tb_recovery #(
    parameter int QUALIFY_FLOOR = sdm_pkg::QUALIFY_FLOOR_DEFAULT
);
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;

  localparam int EVT_OFFSET = EVT_OFFSET_DEFAULT;
  localparam int EVT_SLOTS = EVT_OFFSET / 2;
  localparam int FIELDS = 41;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           job_valid;
  symbol_job_t                    job;
  logic                           ctl_valid;
  recovery_ctl_t                  ctl;
  recovery_cfg_t                  cfg;
  logic             [       11:0] eq_gated;
  logic             [       11:0] eq_dwell;
  logic             [        3:0] eq_mma;
  logic                           eq_select;
  logic                           eq_parity_err;
  logic                           eq_diverge;
  logic                           car_parity_err;
  logic                           car_alias;
  logic                           car_beyond;
  logic                           car_pinned;
  logic                           car_starvation;
  logic signed      [PHASE_W-1:0] car_loop_freq;
  logic signed      [PHASE_W-1:0] car_coarse_freq;
  logic signed      [PHASE_W-1:0] car_resolved_freq;
  logic signed      [PHASE_W-1:0] car_r3_freq;
  logic                           mon_parity_err;
  logic                           mon_mer_ok;
  logic                           mon_mer_loss;
  logic                           mon_lock_pass;
  logic                           mon_lock_fail;
  logic                           mon_false_lock;
  logic                           mon_phase_hit;
  logic                           mon_cycle_slip;
  logic                           mon_quad_jump;
  logic                           mon_runaway;
  logic                           inject_arm;
  logic             [   CH_W-1:0] inject_ch;
  logic                           inject_done;
  logic                           out_valid;
  logic             [   CH_W-1:0] out_ch;
  logic                           rec_valid;
  logic                           rec_gap;
  logic                           rec_carrier_lock;
  logic                           invalidate;
  logic             [NUM_EVT-1:0] events;
  recovery_status_t               status;
  logic                           cmd_valid;
  sample_cmd_t                    cmd;
  logic                           restart_full;

  always #1 clk = !clk;

  sdm_recovery #(
      .EVT_OFFSET   (EVT_OFFSET),
      .QUALIFY_FLOOR(QUALIFY_FLOOR)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_job_valid        (job_valid),
      .i_job              (job),
      .o_ctl_valid        (ctl_valid),
      .o_ctl              (ctl),
      .i_cfg              (cfg),
      .i_eq_gated         (eq_gated),
      .i_eq_dwell         (eq_dwell),
      .i_eq_mma           (eq_mma),
      .i_eq_parity_err    (eq_parity_err),
      .i_eq_diverge       (eq_diverge),
      .i_eq_select        (eq_select),
      .i_car_parity_err   (car_parity_err),
      .i_car_alias        (car_alias),
      .i_car_beyond       (car_beyond),
      .i_car_pinned       (car_pinned),
      .i_car_starvation   (car_starvation),
      .i_car_loop_freq    (car_loop_freq),
      .i_car_coarse_freq  (car_coarse_freq),
      .i_car_resolved_freq(car_resolved_freq),
      .i_car_r3_freq      (car_r3_freq),
      .i_mon_parity_err   (mon_parity_err),
      .i_mon_mer_ok       (mon_mer_ok),
      .i_mon_mer_loss     (mon_mer_loss),
      .i_mon_lock_pass    (mon_lock_pass),
      .i_mon_lock_fail    (mon_lock_fail),
      .i_mon_false_lock   (mon_false_lock),
      .i_mon_phase_hit    (mon_phase_hit),
      .i_mon_cycle_slip   (mon_cycle_slip),
      .i_mon_quad_jump    (mon_quad_jump),
      .i_mon_runaway      (mon_runaway),
      .i_inject_arm       (inject_arm),
      .i_inject_ch        (inject_ch),
      .o_inject_done      (inject_done),
      .o_out_valid        (out_valid),
      .o_out_ch           (out_ch),
      .o_rec_valid        (rec_valid),
      .o_rec_gap          (rec_gap),
      .o_rec_carrier_lock (rec_carrier_lock),
      .o_invalidate       (invalidate),
      .o_events           (events),
      .o_status           (status),
      .o_cmd_valid        (cmd_valid),
      .o_cmd              (cmd),
      .o_cmd_full         (restart_full)
  );

  // SLOT FILE
  // One line per slot: "I" for an idle slot, or "J" and the job fields in
  // the order written by test_recovery.py.
  longint slots[$] [FIELDS];
  bit     busy [$];

  task automatic load_slots(input string path);
    int     file;
    string  kind;
    longint fields[FIELDS];
    int     got;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    while (!$feof(
        file
    )) begin
      got = $fscanf(file, "%s", kind);
      if (got != 1) break;
      if (kind == "I") begin
        slots.push_back(fields);
        busy.push_back(1'b0);
      end else begin
        for (int k = 0; k < FIELDS; k++) begin
          got = $fscanf(file, "%d", fields[k]);
        end
        slots.push_back(fields);
        busy.push_back(1'b1);
      end
    end
    $fclose(file);
  endtask

  // DRIVERS
  task automatic drive_job(input int slot);
    job = '0;
    job_valid = 1'b0;

    if (slot < slots.size() && busy[slot]) begin
      job_valid = 1'b1;
      job.ch = CH_W'(slots[slot][0]);
      job.reinit = slots[slot][1][0];
      job.mid.restart = slots[slot][2][0];
      job.mid.sparity = slots[slot][3][0];
      job.ontime.los = slots[slot][4][0];
      job.ontime.gap = slots[slot][5][0];
      job.icount = ICOUNT_W'(slots[slot][6]);
      // The level step rides on either interpolant
      if (job.icount[1]) job.mid.step = slots[slot][31][0];
      else job.ontime.step = slots[slot][31][0];
      if (slots[slot][7] != 0) begin
        inject_arm = 1'b1;
        inject_ch  = job.ch;
      end
    end
  endtask

  task automatic drive_events(input int slot);
    cfg = '0;
    eq_gated = '0;
    eq_dwell = '0;
    eq_mma = '0;
    eq_select = 1'b0;
    {eq_parity_err, eq_diverge, car_parity_err, car_alias, car_starvation} = '0;
    {car_beyond, car_pinned} = '0;
    {mon_parity_err, mon_mer_ok, mon_mer_loss, mon_false_lock, mon_phase_hit} = '0;
    {mon_cycle_slip, mon_quad_jump, mon_runaway, mon_lock_pass, mon_lock_fail} = '0;
    car_loop_freq = '0;
    car_coarse_freq = '0;
    car_resolved_freq = '0;
    car_r3_freq = '0;
    if (slot >= 0 && slot < slots.size() && busy[slot]) begin
      cfg.settle = 16'(slots[slot][8]);
      cfg.dwell = 16'(slots[slot][9]);
      cfg.timeout = 20'(slots[slot][10]);
      cfg.max_doublings = 4'(slots[slot][11]);
      cfg.max_failures = 4'(slots[slot][12]);
      cfg.freq_step = PHASE_W'(slots[slot][13]);
      eq_parity_err = slots[slot][14][0];
      eq_diverge = slots[slot][15][0];
      car_parity_err = slots[slot][16][0];
      car_alias = slots[slot][17][0];
      car_starvation = slots[slot][18][0];
      car_loop_freq = PHASE_W'(slots[slot][19]);
      car_coarse_freq = PHASE_W'(slots[slot][20]);
      mon_parity_err = slots[slot][21][0];
      mon_mer_ok = slots[slot][22][0];
      mon_mer_loss = slots[slot][23][0];
      mon_false_lock = slots[slot][24][0];
      mon_phase_hit = slots[slot][25][0];
      mon_cycle_slip = slots[slot][26][0];
      mon_quad_jump = slots[slot][27][0];
      mon_runaway = slots[slot][28][0];
      mon_lock_pass = slots[slot][29][0];
      mon_lock_fail = slots[slot][30][0];
      cfg.modulation = mod_e'(slots[slot][32]);
      eq_gated = 12'(slots[slot][33]);
      eq_dwell = 12'(slots[slot][34]);
      car_beyond = slots[slot][35][0];
      car_pinned = slots[slot][36][0];
      car_resolved_freq = PHASE_W'(slots[slot][37]);
      car_r3_freq = PHASE_W'(slots[slot][38]);
      eq_mma = 4'(slots[slot][39]);
      eq_select = slots[slot][40][0];
    end
  endtask

  // RUN
  string in_path;
  string out_path;
  int    out_file;
  int    max_cycles;
  int    cycle = 0;
  int    jobs_in = 0;
  int    ctl_out = 0;
  int    rec_out = 0;

  initial begin
    if (!$value$plusargs("in=%s", in_path)) in_path = "slots.txt";
    if (!$value$plusargs("out=%s", out_path)) out_path = "outputs.txt";
    $display("tb_recovery: QUALIFY_FLOOR %0d", QUALIFY_FLOOR);
    load_slots(in_path);
    foreach (busy[k]) jobs_in += int'(busy[k]);
    max_cycles = 2 * slots.size() + 4 * EVT_OFFSET + 200;
    out_file   = $fopen(out_path, "w");
    inject_arm = 1'b0;
    inject_ch  = '0;
    drive_job(-1);
    drive_events(-1);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;

    // Jobs go in on even cycles, their events EVT_OFFSET cycles later
    for (int slot = 0; slot < slots.size() + EVT_SLOTS + 4; slot++) begin
      @(negedge clk);
      drive_job(slot);
      drive_events(slot - EVT_SLOTS);
      @(negedge clk);
      job_valid = 1'b0;
      drive_events(-1);
    end
    repeat (10) @(posedge clk);
    $fclose(out_file);
    if (ctl_out != jobs_in || rec_out != jobs_in) begin
      $display("FAIL: %0d jobs in, %0d control and %0d decision outputs", jobs_in, ctl_out,
               rec_out);
    end else begin
      $display("DONE: %0d jobs", jobs_in);
    end
    $finish;
  end

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
    if (rst_n && ctl_valid) begin
      $fdisplay(out_file, "C %0d %0d %0d %0d %0d %0d %0d %0d", ctl.state, ctl.qualified, ctl.gear,
                ctl.eq_mode, ctl.freeze, ctl.centre_load, $unsigned(ctl.centre), ctl.tau_default);
      ctl_out <= ctl_out + 1;
    end
    if (rst_n && out_valid) begin
      $fdisplay(out_file, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                out_ch, rec_valid, rec_gap, rec_carrier_lock, invalidate, events, status.state,
                status.attempts, status.relocks, status.restarts, status.los,
                cmd_valid && cmd.kind == CMD_RESTART, cmd.count, restart_full, inject_done,
                cmd_valid && cmd.kind != CMD_RESTART ? int'(cmd.kind) : 0);
      rec_out <= rec_out + 1;
    end
    if (inject_done) inject_arm <= 1'b0;
  end

endmodule
