// Frame synchronizer cover points

module rsc_sync_fsm_cov
  import rsc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input sync_state_e state,
    input logic        event_valid,
    input sync_event_t event_out,
    input logic        ev_flywheel,
    input logic        ev_slip,
    input logic        ev_loss,
    input logic        ev_inverted
);

  sync_state_e state_q;
  logic        lost;

  // Previous state and a loss since the last acquisition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SYNC_SEARCH;
      lost    <= 1'b0;
    end else begin
      state_q <= state;
      if (ev_loss) lost <= 1'b1;
      else if (state_q == SYNC_SEARCH && state == SYNC_VERIFY) lost <= 1'b0;
    end
  end

  // State transitions
  c_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SYNC_SEARCH && state == SYNC_VERIFY);
  c_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SYNC_VERIFY && state == SYNC_SEARCH);
  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SYNC_VERIFY && state == SYNC_LOCK);
  c_lock_to_flywheel :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SYNC_LOCK && state == SYNC_FLYWHEEL);
  c_flywheel_to_lock :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SYNC_FLYWHEEL && state == SYNC_LOCK);
  c_flywheel_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SYNC_FLYWHEEL && state == SYNC_SEARCH);
  c_reacquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      lost && state_q == SYNC_SEARCH && state == SYNC_VERIFY);

  // Events
  c_ev_flywheel :
  cover property (@(posedge clk) disable iff (!rst_n) ev_flywheel);
  c_ev_slip :
  cover property (@(posedge clk) disable iff (!rst_n) ev_slip);
  c_ev_loss :
  cover property (@(posedge clk) disable iff (!rst_n) ev_loss);
  c_ev_inverted :
  cover property (@(posedge clk) disable iff (!rst_n) ev_inverted);

  // Slip of 1 to 7 either way
  c_slip_early_1 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd1);
  c_slip_early_2 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd2);
  c_slip_early_3 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd3);
  c_slip_early_4 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd4);
  c_slip_early_5 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd5);
  c_slip_early_6 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd6);
  c_slip_early_7 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == -16'sd7);
  c_slip_late_1 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd1);
  c_slip_late_2 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd2);
  c_slip_late_3 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd3);
  c_slip_late_4 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd4);
  c_slip_late_5 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd5);
  c_slip_late_6 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd6);
  c_slip_late_7 :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.slip == 16'sd7);

endmodule

bind rsc_sync_fsm rsc_sync_fsm_cov u_rsc_sync_fsm_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (state),
    .event_valid(event_valid),
    .event_out  (event_out),
    .ev_flywheel(ev_flywheel),
    .ev_slip    (ev_slip),
    .ev_loss    (ev_loss),
    .ev_inverted(ev_inverted)
);
