// Command spacing of the sample-side restart and tracking commands.
module sdm_recovery_command
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;
(
    input  state_e   i_state,
    input  state_e   i_next_state,
    input  logic     i_command,       // restart asked by the decision
    input  logic     i_command_full,
    input  logic     i_flagged,       // the pair carries the sample-side restart flag
    input  logic     i_held,
    input  request_e i_held_kind,
    input  logic     i_sent,
    input  logic     i_landed,
    output logic     o_pending,
    output request_e o_pending_kind,
    output logic     o_send
);

  // A command is sent only once the pair named by the previous one has been processed, so
  // it always finds the sample side's slot empty. Until then the newest request is held,
  // and a held restart is never replaced by a tracking command. A flagged pair has just
  // restarted the sample side and cleared its tracking bit, so it drops a held restart, and
  // a held track on unless the channel goes on in TRACK. A channel that goes on in TRACK
  // asks for track on again.
  logic     track_on;  // track on, at TRACK entry or after a flagged pair in TRACK
  logic     track_change;  // the sample side's tracking bit follows the TRACK state
  logic     request;
  request_e request_kind;
  logic     held_restart;
  logic     held_stale;  // a held track on that the flagged pair has overtaken
  logic     held_kept;

  assign track_on     = i_next_state == ST_TRACK && (i_state != ST_TRACK || i_flagged);
  assign track_change = track_on || (i_state == ST_TRACK && i_next_state != ST_TRACK);
  assign request      = i_command || track_change;
  assign held_restart = i_held_kind == REQ_RESTART || i_held_kind == REQ_FULL;
  assign held_stale   = i_held_kind == REQ_TRACK_ON && i_next_state != ST_TRACK;
  assign held_kept    = i_held && !(i_flagged && (held_restart || held_stale));

  always_comb begin
    if (i_command) request_kind = i_command_full ? REQ_FULL : REQ_RESTART;
    else if (track_on) request_kind = REQ_TRACK_ON;
    else request_kind = REQ_TRACK_OFF;
  end

  always_comb begin
    o_pending = held_kept || request;
    o_pending_kind = i_held_kind;
    if (request && !held_kept) begin
      o_pending_kind = request_kind;
    end else if (i_command) begin
      o_pending_kind = (i_command_full || i_held_kind == REQ_FULL) ? REQ_FULL : REQ_RESTART;
    end else if (request && !held_restart) begin
      o_pending_kind = request_kind;
    end
  end

  assign o_send = o_pending && (!i_sent || i_landed);

endmodule
