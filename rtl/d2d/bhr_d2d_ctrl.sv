// Link handshake, retry and link-down control

`include "bhr_assert.svh"

module bhr_d2d_ctrl
  import bhr_d2d_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic          [ 7:0] retry_limit_i,
    input  logic          [11:0] ack_timeout_i,
    input  logic                 good_init_i,
    input  logic                 good_init_ack_i,
    input  logic                 good_link_i,
    input  logic                 init_ack_sent_i,
    input  logic                 flit_seen_i,
    input  logic                 stalled_i,
    input  logic                 ack_moved_i,
    input  logic                 goback_request_i,
    input  logic                 unacked_i,
    output link_tx_mode_e        mode_o,
    output logic                 active_o,
    output logic                 halt_o,
    output logic                 up_o,
    output logic                 down_o,
    output link_down_e           cause_o,
    output logic                 down_event_o,
    output link_down_e           down_cause_o,
    output logic                 timeout_o,
    output logic                 goback_o,
    output logic                 rewind_o,
    output logic          [ 7:0] log_retries_o
);

  logic peer_seen_q;
  logic init_ack_sent_q;
  logic ack_seen_q;
  logic up_q;
  logic down_q;
  link_down_e cause_q;
  logic stalled_q;
  logic [11:0] timer_q;
  logic [7:0] retry_q;
  logic [7:0] retry_base;
  logic [7:0] retry_next;
  logic retry_over;
  logic [11:0] timeout_limit;
  logic timer_run;
  logic timer_expired;
  logic going_up;
  link_down_e down_cause;

  // Handshake
  assign going_up = !up_q && !down_q && (init_ack_sent_q || init_ack_sent_i)
                    && (ack_seen_q || good_init_ack_i || good_link_i);

  // Retries since the acknowledgement last moved, with a go-back in the same cycle as retry 1.
  // Test the count before the step, because the saturated step never exceeds a limit of 255.
  assign retry_base = ack_moved_i ? '0 : retry_q;
  assign retry_next = (retry_base == '1) ? retry_base : retry_base + 1'b1;
  assign retry_over = up_q && goback_request_i && (retry_base >= retry_limit_i);

  // Pick a cause for going down, in the order the error log ranks them
  always_comb begin
    down_cause = DOWN_NONE;
    if (retry_over) begin
      down_cause = DOWN_RETRY_LIMIT;
    end else if (up_q && good_init_i) begin
      down_cause = DOWN_PEER_RESTART;
    end else if (up_q && !enable_i) begin
      down_cause = DOWN_DISABLED;
    end
  end

  assign down_event_o = !down_q && (down_cause != DOWN_NONE);
  assign down_cause_o = down_cause;
  assign log_retries_o = retry_over ? retry_next : retry_base;

  // A peer restart comes with an INIT flit, which carries no pair, so only the other causes
  // need to stop the receiver
  assign halt_o = retry_over || (up_q && !enable_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_seen_q <= 1'b0;
      init_ack_sent_q <= 1'b0;
      ack_seen_q <= 1'b0;
      up_q <= 1'b0;
      down_q <= 1'b0;
      cause_q <= DOWN_NONE;
    end else begin
      if (good_init_i || good_init_ack_i) begin
        peer_seen_q <= 1'b1;
      end
      if (init_ack_sent_i) begin
        init_ack_sent_q <= 1'b1;
      end
      if (good_init_ack_i || good_link_i) begin
        ack_seen_q <= 1'b1;
      end
      if (down_event_o) begin
        up_q <= 1'b0;
        down_q <= 1'b1;
        cause_q <= down_cause;
      end else if (going_up) begin
        up_q <= 1'b1;
      end
    end
  end

  // Flits to offer
  always_comb begin
    if (down_q || (!up_q && !enable_i)) begin
      mode_o = TX_OFF;
    end else if (up_q) begin
      mode_o = TX_LINK;
    end else if (peer_seen_q) begin
      mode_o = TX_INIT_ACK;
    end else begin
      mode_o = TX_INIT;
    end
  end

  // Data is accepted from the flit that brings the side up
  assign active_o = !down_q && (up_q || init_ack_sent_q || init_ack_sent_i);
  assign up_o = up_q;
  assign down_o = down_q;
  assign cause_o = cause_q;
  // A go-back counts only when the link stays up. The transmitter rewinds on every request,
  // which keeps the limit check and the CRC off its pointer paths. Nothing new is offered from
  // the cycle the link goes down, so a rewind then has no effect.
  assign goback_o = goback_request_i && !down_event_o;
  assign rewind_o = goback_request_i;

  // Count acknowledgement time in cycles that deliver a flit which does not move the
  // acknowledgement, while this side's PHY takes what it is offered. The arrival is seen a
  // cycle late, so the stall is delayed to match.
  assign timeout_limit = (ack_timeout_i == '0) ? 12'd1 : ack_timeout_i;
  assign timer_run = up_q && flit_seen_i && !stalled_q && unacked_i && !ack_moved_i;
  assign timer_expired = timer_run && ((timer_q + 1'b1) >= timeout_limit);
  assign timeout_o = timer_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      timer_q   <= '0;
    end else begin
      stalled_q <= stalled_i;
      if (rewind_o || ack_moved_i || !unacked_i || timer_expired) begin
        timer_q <= '0;
      end else if (timer_run) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // Retry count, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= '0;
    end else if (goback_o) begin
      retry_q <= retry_next;
    end else if (ack_moved_i) begin
      retry_q <= '0;
    end
  end

  `BHR_ASSERT(ctrl_down_sticky, down_q |=> down_q, clk_i, rst_ni)
  `BHR_ASSERT(ctrl_up_not_down, !(up_q && down_q), clk_i, rst_ni)
  `BHR_ASSERT(ctrl_up_after_handshake, up_q |-> init_ack_sent_q, clk_i, rst_ni)
  `BHR_ASSERT(ctrl_cause_when_down, down_q |-> (cause_q != DOWN_NONE), clk_i, rst_ni)
  `BHR_ASSERT(ctrl_goback_only_up, goback_o |-> up_q, clk_i, rst_ni)
  `BHR_ASSERT_KNOWN(ctrl_mode_known, mode_o, clk_i, rst_ni)

endmodule
