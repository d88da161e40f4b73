// Ring stop request class

`include "bhr_assert.svh"

module bhr_ring_req_class
  import bhr_pkg::*;
#(
  parameter int unsigned WaitBound = 8
) (
  input logic        clk_i,
  input logic        rst_ni,
  input slice_id_t   slice_id_i,
  input logic        enable_i,
  input slice_mask_t cw_route_i,

  // Request slots of both rings
  input  ring_req_t ring_cw_req_i,
  output ring_req_t ring_cw_req_o,
  input  ring_req_t ring_ccw_req_i,
  output ring_req_t ring_ccw_req_o,

  // Transient request injection from the MSHR file
  input  logic          treq_valid_i,
  output logic          treq_ready_o,
  input  ring_req_msg_t treq_i,

  // Persistent message injection from the persistent table
  input  logic          preq_valid_i,
  output logic          preq_ready_o,
  input  ring_req_msg_t preq_i,

  // Transient requests for the snoop responder
  output logic          snp_valid_o,
  input  logic          snp_ready_i,
  output ring_req_msg_t snp_o,

  // Transient requests for the home agent
  output logic          hreq_valid_o,
  input  logic          hreq_ready_i,
  output ring_req_msg_t hreq_o,

  // Persistent messages, always accepted
  output logic          pmsg_valid_o,
  output ring_req_msg_t pmsg_o
);

  localparam int unsigned PartEntries = 2;
  // Each slice has one persistent request at a time, so bursts of persistent messages are short.
  // The queue drains one message a cycle and asserts on overflow.
  localparam int unsigned PmsgEntries = 2 * NumSlices;
  localparam int unsigned PartCountW = $clog2(PartEntries + 1);
  localparam int unsigned PmsgCountW = $clog2(PmsgEntries + 1);

  slice_mask_t self_bit;

  assign self_bit = slice_mask_t'(1) << slice_id_i;

  // Part queues, one per ring and one local
  ring_req_msg_t                  treq_cw;
  ring_req_msg_t                  treq_ccw;
  ring_req_msg_t                  preq_cw;
  ring_req_msg_t                  preq_ccw;
  logic                           treq_local;
  logic                           preq_local;
  logic                           treq_take;
  logic                           preq_take;

  logic                           tcw_valid;
  logic                           tcw_fifo_valid;
  logic                           tccw_fifo_valid;
  ring_req_msg_t                  tcw_fifo_head;
  ring_req_msg_t                  tccw_fifo_head;
  logic                           tccw_valid;
  logic                           tloc_valid;
  logic                           pcw_valid;
  logic                           pccw_valid;
  ring_req_msg_t                  tcw_head;
  ring_req_msg_t                  tccw_head;
  ring_req_msg_t                  tloc_head;
  ring_req_msg_t                  pcw_head;
  ring_req_msg_t                  pccw_head;
  logic                           tcw_pop;
  logic                           tccw_pop;
  logic                           tloc_pop;
  logic                           pcw_pop;
  logic                           pccw_pop;
  logic          [PartCountW-1:0] tcw_count;
  logic          [PartCountW-1:0] tccw_count;
  logic          [PartCountW-1:0] tloc_count;
  logic          [PartCountW-1:0] pcw_count;
  logic          [PartCountW-1:0] pccw_count;

  // Split each message by ring
  always_comb begin
    treq_cw = treq_i;
    treq_cw.dest = treq_i.dest & cw_route_i;
    treq_ccw = treq_i;
    treq_ccw.dest = treq_i.dest & ~cw_route_i & ~self_bit;
    treq_local = ((treq_i.dest & self_bit) != '0) && (home_slice(treq_i.line) == slice_id_i);
    preq_cw = preq_i;
    preq_cw.dest = preq_i.dest & cw_route_i;
    preq_ccw = preq_i;
    preq_ccw.dest = preq_i.dest & ~cw_route_i & ~self_bit;
    preq_local = (preq_i.dest & self_bit) != '0;
  end

  // Accept when every part queue has room
  assign treq_ready_o = enable_i && (int'(tcw_count) < PartEntries)
                        && (int'(tccw_count) < PartEntries) && (int'(tloc_count) < PartEntries);
  assign preq_ready_o = enable_i && (int'(pcw_count) < PartEntries)
                        && (int'(pccw_count) < PartEntries);
  assign treq_take = treq_valid_i && treq_ready_o;
  assign preq_take = preq_valid_i && preq_ready_o;

  bhr_ring_fifo #(
    .T    (ring_req_msg_t),
    .Depth(PartEntries)
  ) u_treq_cw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (treq_take && (treq_cw.dest != '0) && !(!tcw_fifo_valid && tcw_pop)),
    .data_i (treq_cw),
    .pop_i  (tcw_pop && tcw_fifo_valid),
    .valid_o(tcw_fifo_valid),
    .data_o (tcw_fifo_head),
    .count_o(tcw_count)
  );

  // Offer a request through an empty part queue in its accept cycle
  assign tcw_valid = tcw_fifo_valid || (treq_take && (treq_cw.dest != '0));
  assign tcw_head  = tcw_fifo_valid ? tcw_fifo_head : treq_cw;

  bhr_ring_fifo #(
    .T    (ring_req_msg_t),
    .Depth(PartEntries)
  ) u_treq_ccw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (treq_take && (treq_ccw.dest != '0) && !(!tccw_fifo_valid && tccw_pop)),
    .data_i (treq_ccw),
    .pop_i  (tccw_pop && tccw_fifo_valid),
    .valid_o(tccw_fifo_valid),
    .data_o (tccw_fifo_head),
    .count_o(tccw_count)
  );

  assign tccw_valid = tccw_fifo_valid || (treq_take && (treq_ccw.dest != '0));
  assign tccw_head  = tccw_fifo_valid ? tccw_fifo_head : treq_ccw;

  bhr_ring_fifo #(
    .T    (ring_req_msg_t),
    .Depth(PartEntries)
  ) u_treq_local (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (treq_take && treq_local),
    .data_i (treq_i),
    .pop_i  (tloc_pop),
    .valid_o(tloc_valid),
    .data_o (tloc_head),
    .count_o(tloc_count)
  );

  bhr_ring_fifo #(
    .T    (ring_req_msg_t),
    .Depth(PartEntries)
  ) u_preq_cw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (preq_take && (preq_cw.dest != '0)),
    .data_i (preq_cw),
    .pop_i  (pcw_pop),
    .valid_o(pcw_valid),
    .data_o (pcw_head),
    .count_o(pcw_count)
  );

  bhr_ring_fifo #(
    .T    (ring_req_msg_t),
    .Depth(PartEntries)
  ) u_preq_ccw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (preq_take && (preq_ccw.dest != '0)),
    .data_i (preq_ccw),
    .pop_i  (pccw_pop),
    .valid_o(pccw_valid),
    .data_o (pccw_head),
    .count_o(pccw_count)
  );

  // Request lanes
  logic          cw_arrive;
  logic          cw_arrive_persistent;
  ring_req_msg_t cw_arrive_msg;
  logic          cw_eject;
  logic          ccw_arrive;
  logic          ccw_arrive_persistent;
  ring_req_msg_t ccw_arrive_msg;
  logic          ccw_eject;

  bhr_ring_req_lane #(
    .WaitBound(WaitBound)
  ) u_req_cw (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_id_i),
    .enable_i           (enable_i),
    .slot_i             (ring_cw_req_i),
    .slot_o             (ring_cw_req_o),
    .arrive_o           (cw_arrive),
    .arrive_persistent_o(cw_arrive_persistent),
    .arrive_msg_o       (cw_arrive_msg),
    .eject_i            (cw_eject),
    .tsrc_valid_i       (tcw_valid),
    .tsrc_i             (tcw_head),
    .tsrc_pop_o         (tcw_pop),
    .psrc_valid_i       (pcw_valid),
    .psrc_i             (pcw_head),
    .psrc_pop_o         (pcw_pop)
  );

  bhr_ring_req_lane #(
    .WaitBound(WaitBound)
  ) u_req_ccw (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_id_i),
    .enable_i           (enable_i),
    .slot_i             (ring_ccw_req_i),
    .slot_o             (ring_ccw_req_o),
    .arrive_o           (ccw_arrive),
    .arrive_persistent_o(ccw_arrive_persistent),
    .arrive_msg_o       (ccw_arrive_msg),
    .eject_i            (ccw_eject),
    .tsrc_valid_i       (tccw_valid),
    .tsrc_i             (tccw_head),
    .tsrc_pop_o         (tccw_pop),
    .psrc_valid_i       (pccw_valid),
    .psrc_i             (pccw_head),
    .psrc_pop_o         (pccw_pop)
  );

  // Deliver transient requests from both rings and the local queue
  localparam int unsigned Candidates = 3;

  logic          [Candidates-1:0] cand_valid;
  ring_req_msg_t                  cand_msg     [Candidates];
  logic          [Candidates-1:0] cand_snoop;
  logic          [Candidates-1:0] cand_home;
  logic          [Candidates-1:0] cand_grant;
  logic          [          15:0] lfsr_q;
  logic          [           2:0] local_wait_q;
  logic                           cw_first;
  logic                           local_first;
  int unsigned                    order        [Candidates];

  assign cand_valid[0] = cw_arrive && !cw_arrive_persistent;
  assign cand_valid[1] = ccw_arrive && !ccw_arrive_persistent;
  assign cand_valid[2] = tloc_valid && enable_i;
  assign cand_msg[0]   = cw_arrive_msg;
  assign cand_msg[1]   = ccw_arrive_msg;
  assign cand_msg[2]   = tloc_head;

  always_comb begin
    for (int unsigned cand = 0; cand < Candidates; cand++) begin
      cand_snoop[cand] = cand_msg[cand].requester != slice_id_i;
      cand_home[cand]  = home_slice(cand_msg[cand].line) == slice_id_i;
    end
  end

  // Order the candidates. A reserved slot is one some stop is waiting for, so its flit ejects
  // first. Between equals a pseudo-random bit decides, because a fixed rotation can fall in step
  // with the ring period and refuse the same flit on every pass. The local request goes last
  // unless it has waited four cycles.
  assign cw_first = (ring_cw_req_i.rsv.valid != ring_ccw_req_i.rsv.valid) ?
                    ring_cw_req_i.rsv.valid : lfsr_q[0];
  assign local_first = local_wait_q[2];

  always_comb begin
    order[0] = cw_first ? 0 : 1;
    order[1] = cw_first ? 1 : 0;
    order[2] = 2;
    if (local_first) begin
      order[2] = order[1];
      order[1] = order[0];
      order[0] = 2;
    end
  end

  // Snoop ejection queue. Both rings can bring a snoop in one cycle, and a flit refused here goes
  // a whole lap round, so a second snoop waits here instead. An empty queue passes a snoop
  // straight to a ready responder.
  localparam int unsigned SnoopEntries = 4;
  localparam int unsigned SnoopCountW = $clog2(SnoopEntries + 1);

  logic                            sq_valid;
  ring_req_msg_t                   sq_head;
  logic          [SnoopCountW-1:0] sq_count;
  logic          [            1:0] sq_push;
  ring_req_msg_t [            1:0] sq_data;
  logic                            sq_pop;
  logic                            snoop_direct;
  int unsigned                     snoop_room;

  assign snoop_direct = !sq_valid && snp_ready_i;
  assign snoop_room   = SnoopEntries - int'(sq_count) + (snp_ready_i ? 1 : 0);

  // Grant in that order. A flit that needs a full queue keeps its bit and goes round.
  always_comb begin
    int unsigned snoops;
    int unsigned port;
    logic home_used;
    snoops = 0;
    port = 0;
    home_used = 1'b0;
    cand_grant = '0;
    snp_valid_o = 1'b0;
    hreq_valid_o = 1'b0;
    snp_o = sq_head;
    hreq_o = cand_msg[0];
    sq_push = '0;
    sq_data = {cand_msg[0], cand_msg[0]};
    for (int unsigned rank = 0; rank < Candidates; rank++) begin
      for (int unsigned cand = 0; cand < Candidates; cand++) begin
        if ((order[rank] == cand) && cand_valid[cand]
            && (!cand_snoop[cand] || ((snoops < snoop_room) && (snoops < 2)))
            && (!cand_home[cand] || (hreq_ready_i && !home_used))) begin
          cand_grant[cand] = 1'b1;
          if (cand_snoop[cand]) begin
            if (snoop_direct && (snoops == 0)) begin
              snp_valid_o = 1'b1;
              snp_o = cand_msg[cand];
            end else begin
              port = snoop_direct ? (snoops - 1) : snoops;
              sq_push[port] = 1'b1;
              sq_data[port] = cand_msg[cand];
            end
            snoops++;
          end
          if (cand_home[cand]) begin
            home_used = 1'b1;
            hreq_valid_o = 1'b1;
            hreq_o = cand_msg[cand];
          end
        end
      end
    end
    if (sq_valid) begin
      snp_valid_o = snp_ready_i;
      snp_o = sq_head;
    end
  end

  assign sq_pop = sq_valid && snp_ready_i;

  bhr_ring_fifo #(
    .T     (ring_req_msg_t),
    .Depth (SnoopEntries),
    .Pushes(2)
  ) u_snoop_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (sq_push),
    .data_i (sq_data),
    .pop_i  (sq_pop),
    .valid_o(sq_valid),
    .data_o (sq_head),
    .count_o(sq_count)
  );

  assign cw_eject  = cand_grant[0];
  assign ccw_eject = cand_grant[1];
  assign tloc_pop  = cand_grant[2];

  // Step the tie-break register and age the local request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= 16'hace1;
      local_wait_q <= '0;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      if (!cand_valid[2] || cand_grant[2]) begin
        local_wait_q <= '0;
      end else if (!local_first) begin
        local_wait_q <= local_wait_q + 3'd1;
      end
    end
  end

  // Queue persistent messages in arrival order
  logic          [           2:0] pmsg_push;
  ring_req_msg_t [           2:0] pmsg_data;
  // The count is only watched by the queue's own checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [PmsgCountW-1:0] pmsg_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pmsg_push = {preq_take && preq_local, ccw_arrive_persistent, cw_arrive_persistent};
  assign pmsg_data = {preq_i, ccw_arrive_msg, cw_arrive_msg};

  bhr_ring_fifo #(
    .T     (ring_req_msg_t),
    .Depth (PmsgEntries),
    .Pushes(3)
  ) u_pmsg (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (pmsg_push),
    .data_i (pmsg_data),
    .pop_i  (pmsg_valid_o),
    .valid_o(pmsg_valid_o),
    .data_o (pmsg_o),
    .count_o(pmsg_count)
  );

  // Checks
  `BHR_ASSERT(req_snoop_accepted, !snp_valid_o || snp_ready_i, clk_i, rst_ni)
  `BHR_ASSERT(req_home_accepted, !hreq_valid_o || hreq_ready_i, clk_i, rst_ni)

endmodule
