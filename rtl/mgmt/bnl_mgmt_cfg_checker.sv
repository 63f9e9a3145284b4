// Commit rule of the box mode and its survival of a core reset alone.
module bnl_mgmt_cfg_checker
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_bus,
    input logic commit,
    input logic box_busy,
    input logic quiet,
    input logic mode_wait,
    input logic pending,
    input cfg_t shadow,
    input cfg_t active,
    input logic refused,
    input logic commit_refused
);

  localparam logic [NetIdW-1:0] PrpNetIdReset = 3'd1;

  // The mode fields are known only from the first power-up on, when both
  // resets are high together. The checks start a cycle after that edge,
  // because a disable condition is read at once and not sampled.
  logic power_up_seen;
  logic checks_on;

  bnl_reset_seen u_power_up_seen (
      .clk      (clk),
      .rst      (rst && rst_bus),
      .checks_on(power_up_seen)
  );

  initial checks_on = 1'b0;

  always @(posedge clk) checks_on <= power_up_seen;

  // A held mode commit is tried again in every cycle.
  logic attempt;

  assign attempt = commit || mode_wait;

  // MODE CHANGE
  a_mode_change_ports_stopped :
  assert property (@(posedge clk) disable iff (!checks_on) ($changed(
      active.box_mode
  ) || $changed(
      active.prp_net_id
  )) && !$past(
      rst && rst_bus
  ) |-> $past(
      attempt && !rst && active.port_enable[PORT_INTERLINK:PORT_LAN_A] == '0
  ))
  else $error("box mode or net identifier changed while port 0, 1 or 2 was enabled");

  a_mode_change_quiet :
  assert property (@(posedge clk) disable iff (!checks_on) ($changed(
      active.box_mode
  ) || $changed(
      active.prp_net_id
  )) && !$past(
      rst && rst_bus
  ) |-> $past(
      quiet
  ))
  else $error("box mode or net identifier changed before the box was drained");

  a_busy_restarts_quiet :
  assert property (@(posedge clk) disable iff (!checks_on) $past(box_busy) |-> !quiet)
  else $error("the box counted as drained right after a busy cycle");

  // HELD COMMIT
  a_wait_copies_nothing :
  assert property (@(posedge clk) disable iff (!checks_on) mode_wait && !$past(
      rst
  ) |-> $stable(
      active
  ))
  else $error("the active configuration changed while a mode commit was held");

  a_wait_pending :
  assert property (@(posedge clk) disable iff (!checks_on) mode_wait |-> pending && !refused)
  else $error("a held mode commit without STATUS.commit_pending");

  a_wait_has_mode_change :
  assert property (@(posedge clk) disable iff (!checks_on) mode_wait |-> $past(
      shadow.box_mode != active.box_mode || shadow.prp_net_id != active.prp_net_id
  ))
  else $error("a commit was held without a mode change");

  a_coupling_has_net_id :
  assert property (@(posedge clk) disable iff (!checks_on) !(mode_is_coupling(
      active.box_mode
  ) && active.prp_net_id == '0))
  else $error("coupling mode active with net identifier 0");

  // REFUSED COMMIT
  a_refused_copies_nothing :
  assert property (@(posedge clk) disable iff (!checks_on) refused |-> $stable(active))
  else $error("a refused commit changed the active configuration");

  a_refused_without_net_id :
  assert property (@(posedge clk) disable iff (!checks_on) $past(
      attempt && !rst && mode_is_coupling(shadow.box_mode) && shadow.prp_net_id == '0
  ) |-> refused)
  else $error("commit of a coupling mode with net identifier 0 was carried out");

  a_refused_with_ports_enabled :
  assert property (@(posedge clk) disable iff (!checks_on) $past(
      attempt && !rst && active.port_enable[PORT_INTERLINK:PORT_LAN_A] != '0
      && (shadow.box_mode != active.box_mode || shadow.prp_net_id != active.prp_net_id)
  ) |-> refused)
  else $error("mode commit carried out while port 0, 1 or 2 was enabled");

  a_carried_copies_shadow :
  assert property (@(posedge clk) disable iff (!checks_on) $past(
      attempt && !rst
  ) && !refused && !mode_wait |-> active == $past(
      shadow
  ) && !commit_refused)
  else $error("a commit carried out did not copy the shadow or left commit_refused set");

  a_refused_status :
  assert property (@(posedge clk) disable iff (!checks_on) refused |-> commit_refused)
  else $error("refused commit without STATUS.commit_refused");

  a_refused_status_held :
  assert property (@(posedge clk) disable iff (!checks_on) $past(
      commit_refused && !attempt && !rst
  ) |-> commit_refused)
  else $error("STATUS.commit_refused cleared without a commit or reset");

  // RESETS
  a_core_reset_keeps_mode :
  assert property (@(posedge clk) disable iff (!checks_on) $past(
      rst && !rst_bus
  ) |-> $stable(
      active.box_mode
  ) && $stable(
      active.prp_net_id
  ) && $stable(
      shadow.box_mode
  ) && $stable(
      shadow.prp_net_id
  ))
  else $error("a core reset alone changed the box mode or net identifier");

  a_power_up_mode :
  assert property (@(posedge clk) disable iff (!checks_on) $past(
      rst && rst_bus
  ) |-> active.box_mode == MODE_PRP && active.prp_net_id == PrpNetIdReset &&
      shadow.box_mode == MODE_PRP && shadow.prp_net_id == PrpNetIdReset)
  else $error("box mode or net identifier not at its reset value after both resets");

endmodule
