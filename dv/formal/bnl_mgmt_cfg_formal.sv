// Formal harness: commit rule of the box mode, the held mode commit, and the mode's survival of a core reset alone.
module bnl_mgmt_cfg_formal
  import bnl_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    input logic                 rst_bus,
    input logic [AxilAddrW-1:2] word,
    input logic                 write,
    input logic [AxilDataW-1:0] write_data,
    input logic                 commit,
    input logic                 box_busy
);

  localparam logic [NetIdW-1:0] PrpNetIdReset = 3'd1;
  localparam int QuietCycles = 3;  // short, so that the cover task reaches a carried mode commit

  // DESIGN UNDER PROOF
  /* verilator lint_off UNUSEDSIGNAL */  // outputs that no property here reads
  logic [AxilDataW-1:0] read_data;
  logic                 read_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 pending;
  cfg_t                 active;
  logic [    TimeW-1:0] time_offset;
  logic                 refused;
  logic                 commit_refused;
  logic                 mode_wait;

  bnl_mgmt_cfg #(
      .QuietCycles(QuietCycles)
  ) u_cfg (
      .clk           (clk),
      .rst           (rst),
      .rst_bus       (rst_bus),
      .word          (word),
      .read_data     (read_data),
      .read_hit      (read_hit),
      .write         (write),
      .write_data    (write_data),
      .commit        (commit),
      .box_busy      (box_busy),
      .active        (active),
      .time_offset   (time_offset),
      .pending       (pending),
      .refused       (refused),
      .commit_refused(commit_refused),
      .mode_wait     (mode_wait)
  );

  cfg_t shadow;
  logic quiet;
  logic attempt;

  assign shadow  = u_cfg.shadow;
  assign quiet   = u_cfg.quiet;
  assign attempt = commit || mode_wait;

  // POWER-UP FIRST
  // The solver starts from the declared value, and the first cycle holds both
  // resets, as at power-up. Later cycles take any reset pattern.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    if (first_cycle) assume (rst && rst_bus);
  end

  // PREVIOUS CYCLE
  logic             past_power_up;
  logic             past_core_reset;
  logic             past_commit;
  logic             past_attempt;
  logic             past_quiet;
  logic             past_busy;
  logic             past_mode_wait;
  logic             past_ports_stopped;
  logic             past_mode_change;
  logic             past_net_id_missing;
  logic             past_commit_refused;
  cfg_t             past_active;
  cfg_t             past_shadow;
  logic [TimeW-1:0] past_time_offset;

  always_ff @(posedge clk) begin
    past_power_up <= rst && rst_bus;
    past_core_reset <= rst && !rst_bus;
    past_commit <= commit && !rst;
    past_attempt <= attempt && !rst;
    past_quiet <= quiet;
    past_busy <= box_busy;
    past_mode_wait <= mode_wait;
    past_ports_stopped <= active.port_enable[PORT_INTERLINK:PORT_LAN_A] == '0;
    past_mode_change <= shadow.box_mode != active.box_mode
        || shadow.prp_net_id != active.prp_net_id;
    past_net_id_missing <= mode_is_coupling(shadow.box_mode) && shadow.prp_net_id == '0;
    past_commit_refused <= commit_refused;
    past_active <= active;
    past_shadow <= shadow;
    past_time_offset <= time_offset;
  end

  logic active_mode_moved;
  logic shadow_mode_moved;

  assign active_mode_moved = active.box_mode != past_active.box_mode
      || active.prp_net_id != past_active.prp_net_id;
  assign shadow_mode_moved = shadow.box_mode != past_shadow.box_mode
      || shadow.prp_net_id != past_shadow.prp_net_id;

  // PROPERTIES
  // The bound checker bnl_mgmt_cfg_checker states each of these as a
  // concurrent assertion of the same name for simulation.
  always_ff @(posedge clk) begin
    if (!first_cycle) begin
      a_mode_change_ports_stopped :
      assert (!active_mode_moved || past_power_up || (past_attempt && past_ports_stopped));

      a_mode_change_quiet : assert (!active_mode_moved || past_power_up || past_quiet);

      a_busy_restarts_quiet : assert (!past_busy || !quiet);

      a_coupling_has_net_id :
      assert (!(mode_is_coupling(active.box_mode) && active.prp_net_id == '0));

      a_refused_copies_nothing :
      assert (!refused || (active == past_active && time_offset == past_time_offset));

      a_refused_without_net_id : assert (!(past_attempt && past_net_id_missing) || refused);

      a_refused_with_ports_enabled :
      assert (!(past_attempt && past_mode_change && !past_ports_stopped) || refused);

      a_carried_copies_shadow :
      assert (!past_attempt || refused || mode_wait || (active == past_shadow && !commit_refused));

      a_wait_copies_nothing :
      assert (!mode_wait || past_power_up || past_core_reset
          || (active == past_active && time_offset == past_time_offset));

      a_wait_pending : assert (!mode_wait || (pending && !refused));

      a_wait_has_mode_change : assert (!mode_wait || past_mode_change);

      a_refused_status : assert (!refused || commit_refused);

      a_refused_status_held :
      assert (!(past_commit_refused && !past_attempt && !past_power_up && !past_core_reset)
          || commit_refused);

      a_core_reset_keeps_mode :
      assert (!past_core_reset || (!active_mode_moved && !shadow_mode_moved));

      a_power_up_mode :
      assert (!past_power_up || (active.box_mode == MODE_PRP && active.prp_net_id == PrpNetIdReset
          && shadow.box_mode == MODE_PRP && shadow.prp_net_id == PrpNetIdReset));
    end
  end

  // COVER
  always_ff @(posedge clk) begin
    if (!first_cycle && !rst) begin
      c_refused_ports : cover (past_commit && past_mode_change && refused);
      c_refused_net_id : cover (past_commit && past_net_id_missing && refused);
      c_coupling_carried : cover (past_commit && !refused && mode_is_coupling(active.box_mode));
      c_hsr_after_core_reset :
      cover (past_core_reset && mode_is_hsr(active.box_mode) && active.port_enable != '0);
      c_held_then_carried :
      cover (!past_power_up && past_mode_wait && !mode_wait && !refused && active_mode_moved);
      c_held_then_refused : cover (!past_power_up && past_mode_wait && refused);
      c_refused_then_carried :
      cover (past_commit_refused && past_commit && !refused && active_mode_moved);
    end
  end

endmodule
