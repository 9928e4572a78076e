// Cover points of the recovery controller, bound into sdm_recovery.
`include "sdm_cover.svh"

module sdm_cover_recovery
  import sdm_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_decided,  // a job's decision stage
    input state_e             i_state,
    input state_e             i_next_state,
    input logic [NUM_EVT-1:0] i_events
);

`define SDM_COVER_STATE(NAME, STATE) \
  c_state_``NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      i_decided && i_state == STATE);

`define SDM_COVER_MOVE(NAME, FROM, TO) \
  c_move_``NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      i_decided && i_state == FROM && i_next_state == TO);

`define SDM_COVER_EVENT(NAME, EVENT) \
  c_event_``NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      i_decided && i_events[EVENT]);

  // STATES
  `SDM_COVER_STATE(init, ST_INIT)
  `SDM_COVER_STATE(settle, ST_SETTLE)
  `SDM_COVER_STATE(acq, ST_ACQ)
  `SDM_COVER_STATE(narrow, ST_NARROW)
  `SDM_COVER_STATE(track, ST_TRACK)
  `SDM_COVER_STATE(hold, ST_HOLD)
  `SDM_COVER_STATE(restart, ST_RESTART)

  // TRANSITIONS
  `SDM_COVER_MOVE(init_settle, ST_INIT, ST_SETTLE)
  `SDM_COVER_MOVE(init_hold, ST_INIT, ST_HOLD)
  `SDM_COVER_MOVE(init_restart, ST_INIT, ST_RESTART)
  `SDM_COVER_MOVE(settle_settle, ST_SETTLE, ST_SETTLE)
  `SDM_COVER_MOVE(settle_acq, ST_SETTLE, ST_ACQ)
  `SDM_COVER_MOVE(settle_hold, ST_SETTLE, ST_HOLD)
  `SDM_COVER_MOVE(settle_restart, ST_SETTLE, ST_RESTART)
  `SDM_COVER_MOVE(acq_acq, ST_ACQ, ST_ACQ)
  `SDM_COVER_MOVE(acq_settle, ST_ACQ, ST_SETTLE)
  `SDM_COVER_MOVE(acq_narrow, ST_ACQ, ST_NARROW)
  `SDM_COVER_MOVE(acq_hold, ST_ACQ, ST_HOLD)
  `SDM_COVER_MOVE(acq_restart, ST_ACQ, ST_RESTART)
  `SDM_COVER_MOVE(narrow_narrow, ST_NARROW, ST_NARROW)
  `SDM_COVER_MOVE(narrow_settle, ST_NARROW, ST_SETTLE)
  `SDM_COVER_MOVE(narrow_track, ST_NARROW, ST_TRACK)
  `SDM_COVER_MOVE(narrow_hold, ST_NARROW, ST_HOLD)
  `SDM_COVER_MOVE(narrow_restart, ST_NARROW, ST_RESTART)
  `SDM_COVER_MOVE(track_track, ST_TRACK, ST_TRACK)
  `SDM_COVER_MOVE(track_settle, ST_TRACK, ST_SETTLE)
  `SDM_COVER_MOVE(track_hold, ST_TRACK, ST_HOLD)
  `SDM_COVER_MOVE(track_restart, ST_TRACK, ST_RESTART)
  `SDM_COVER_MOVE(hold_hold, ST_HOLD, ST_HOLD)
  `SDM_COVER_MOVE(hold_settle, ST_HOLD, ST_SETTLE)
  `SDM_COVER_MOVE(hold_restart, ST_HOLD, ST_RESTART)
  `SDM_COVER_MOVE(restart_restart, ST_RESTART, ST_RESTART)
  `SDM_COVER_MOVE(restart_init, ST_RESTART, ST_INIT)
  `SDM_COVER_MOVE(restart_settle, ST_RESTART, ST_SETTLE)

  // EVENTS
  `SDM_COVER_EVENT(lock, EVT_LOCK)
  `SDM_COVER_EVENT(loss_of_lock, EVT_LOSS_OF_LOCK)
  `SDM_COVER_EVENT(false_lock, EVT_FALSE_LOCK)
  `SDM_COVER_EVENT(phase_hit, EVT_PHASE_HIT)
  `SDM_COVER_EVENT(los, EVT_LOS)
  `SDM_COVER_EVENT(overflow, EVT_OVERFLOW)
  `SDM_COVER_EVENT(alias, EVT_ALIAS)
  `SDM_COVER_EVENT(starvation, EVT_STARVATION)
  `SDM_COVER_EVENT(divergence, EVT_DIVERGENCE)
  `SDM_COVER_EVENT(runaway, EVT_RUNAWAY)
  `SDM_COVER_EVENT(sample_parity, EVT_SAMPLE_PARITY)
  `SDM_COVER_EVENT(symbol_parity, EVT_SYMBOL_PARITY)
  `SDM_COVER_EVENT(restart, EVT_RESTART)
  `SDM_COVER_EVENT(cycle_slip, EVT_CYCLE_SLIP)
  `SDM_COVER_EVENT(quad_jump, EVT_QUAD_JUMP)
  `SDM_COVER_EVENT(level_step, EVT_LEVEL_STEP)

  // LEVEL STEP JOINED TO A LOSS OF LOCK
  c_step_merge : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sdm_recovery.valid2 && sdm_recovery.u_decision.merging);

  // CONTEXT RAM 9
  `SDM_COVER_PARITY_1P(parity_ram9_control, i_clk, sdm_recovery.u_issue.u_control_ram)
  `SDM_COVER_PARITY_1P(parity_ram9_history, i_clk, sdm_recovery.u_prepare.u_history_ram)

`undef SDM_COVER_STATE
`undef SDM_COVER_MOVE
`undef SDM_COVER_EVENT

endmodule
