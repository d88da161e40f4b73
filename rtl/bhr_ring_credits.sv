// Response credits and their return

`include "bhr_assert.svh"

module bhr_ring_credits
  import bhr_pkg::*;
#(
  parameter int unsigned WaitBound = 8
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  slice_id_t       slice_id_i,
  input  logic            enable_i,
  input  ring_crd_t       ring_cw_crd_i,
  output ring_crd_t       ring_cw_crd_o,
  input  ring_crd_t       ring_ccw_crd_i,
  output ring_crd_t       ring_ccw_crd_o,
  // Cache reply reservation
  input  slice_id_t       reply_dest_i,
  input  agent_e          reply_agent_i,
  output logic            reply_ok_o,
  input  logic            reply_take_i,
  input  logic            reply_cancel_i,
  input  slice_id_t       reply_cancel_dest_i,
  input  agent_e          reply_cancel_agent_i,
  // Home agent reservation, toward a cache
  input  slice_id_t       home_dest_i,
  output logic            home_ok_o,
  input  logic            home_take_i,
  input  logic            home_cancel_i,
  input  slice_id_t       home_cancel_dest_i,
  // Eviction head, toward a home agent
  input  slice_id_t       evict_dest_i,
  output logic            evict_ok_o,
  input  logic            evict_take_i,
  // Packets popped by each agent
  input  logic      [1:0] popped_i,
  input  slice_id_t       popped_src_i        [2]
);

  localparam int unsigned Owed = NumSlices * 2;
  localparam int unsigned IndexW = $clog2(Owed);

  logic [CreditCntW-1:0] credit_q     [Owed];
  logic [CreditCntW-1:0] credit_d     [Owed];
  logic [CreditCntW-1:0] owed_q       [Owed];
  logic [CreditCntW-1:0] owed_d       [Owed];
  int                    credit_next  [Owed];
  int                    owed_next    [Owed];
  logic                  turn_q;
  logic [    IndexW-1:0] reply_index;
  logic [    IndexW-1:0] home_index;
  logic [    IndexW-1:0] evict_index;
  logic [CreditCntW-1:0] reply_credit;
  logic [CreditCntW-1:0] home_credit;
  logic [CreditCntW-1:0] evict_credit;

  function automatic logic [IndexW-1:0] credit_index(slice_id_t slice, agent_e agent);
    return {slice, agent};
  endfunction

  assign reply_index = credit_index(reply_dest_i, reply_agent_i);
  assign home_index = credit_index(home_dest_i, AGENT_CACHE);
  assign evict_index = credit_index(evict_dest_i, AGENT_HOME);
  assign reply_credit = credit_q[reply_index];
  assign home_credit = credit_q[home_index];
  assign evict_credit = credit_q[evict_index];

  // When one cache credit is left, the cache side and the home agent take turns for it
  assign reply_ok_o = (reply_credit != '0) && !((reply_agent_i == AGENT_CACHE)
                      && (reply_credit == CreditCntW'(1)) && turn_q);
  assign home_ok_o = (home_credit != '0) && !((home_credit == CreditCntW'(1)) && !turn_q);

  // The eviction head yields a home credit to a cache reservation in the same cycle
  assign evict_ok_o = int'(evict_credit) > ((reply_take_i && (reply_index == evict_index)) ? 1 : 0);

  // Return credits on either ring, by route
  logic [Owed-1:0] owed_cw;
  logic [Owed-1:0] owed_ccw;
  logic [Owed-1:0] sent_cw;
  logic [Owed-1:0] sent_ccw;
  logic            cw_arrive;
  logic            ccw_arrive;

  always_comb begin
    for (int unsigned index = 0; index < Owed; index++) begin
      slice_id_t slice;
      slice = slice_id_t'(index >> 1);
      owed_cw[index] = (owed_q[index] != '0) && (slice != slice_id_i) &&
          route_clockwise(slice_id_i, slice);
      owed_ccw[index] = (owed_q[index] != '0) && (slice != slice_id_i) &&
          !route_clockwise(slice_id_i, slice);
    end
  end

  bhr_ring_crd_lane #(
    .WaitBound(WaitBound)
  ) u_cw (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slice_id_i(slice_id_i),
    .enable_i  (enable_i),
    .slot_i    (ring_cw_crd_i),
    .slot_o    (ring_cw_crd_o),
    .arrive_o  (cw_arrive),
    .owed_i    (owed_cw),
    .sent_o    (sent_cw)
  );

  bhr_ring_crd_lane #(
    .WaitBound(WaitBound)
  ) u_ccw (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slice_id_i(slice_id_i),
    .enable_i  (enable_i),
    .slot_i    (ring_ccw_crd_i),
    .slot_o    (ring_ccw_crd_o),
    .arrive_o  (ccw_arrive),
    .owed_i    (owed_ccw),
    .sent_o    (sent_ccw)
  );

  // Count credits taken, returned and owed
  always_comb begin
    for (int unsigned index = 0; index < Owed; index++) begin
      int back;
      int taken;
      int owing;
      slice_id_t slice;
      agent_e agent;
      slice = slice_id_t'(index >> 1);
      agent = agent_e'(index[0]);

      // Credits coming back to this stop
      back  = 0;
      if (reply_cancel_i && (credit_index(
              reply_cancel_dest_i, reply_cancel_agent_i
          ) == IndexW'(index))) begin
        back++;
      end
      if (home_cancel_i && (credit_index(home_cancel_dest_i, AGENT_CACHE) == IndexW'(index))) begin
        back++;
      end
      if (cw_arrive && (credit_index(
              ring_cw_crd_i.src, ring_cw_crd_i.agent
          ) == IndexW'(index))) begin
        back++;
      end
      if (ccw_arrive && (credit_index(
              ring_ccw_crd_i.src, ring_ccw_crd_i.agent
          ) == IndexW'(index))) begin
        back++;
      end
      if (popped_i[agent] && (popped_src_i[agent] == slice_id_i) && (slice == slice_id_i)) begin
        back++;
      end

      // Credits taken by reservations and the eviction head
      taken = 0;
      if (reply_take_i && (reply_index == IndexW'(index))) begin
        taken++;
      end
      if (home_take_i && (home_index == IndexW'(index))) begin
        taken++;
      end
      if (evict_take_i && (evict_index == IndexW'(index))) begin
        taken++;
      end
      credit_next[index] = int'(credit_q[index]) + back - taken;
      credit_d[index] = CreditCntW'(credit_next[index]);

      // Credits owed to other slices for packets popped here
      owing = 0;
      if (popped_i[agent] && (popped_src_i[agent] == slice) && (slice != slice_id_i)) begin
        owing++;
      end
      owed_next[index] = int'(owed_q[index]) + owing - int'(sent_cw[index]) - int'(sent_ccw[index]);
      owed_d[index] = CreditCntW'(owed_next[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      for (int unsigned index = 0; index < Owed; index++) begin
        credit_q[index] <= CreditCntW'(CreditsPerSource);
        owed_q[index]   <= '0;
      end
    end else begin
      turn_q <= !turn_q;
      for (int unsigned index = 0; index < Owed; index++) begin
        credit_q[index] <= credit_d[index];
        owed_q[index]   <= owed_d[index];
      end
    end
  end

  for (genvar index = 0; index < Owed; index++) begin : g_check
    `BHR_ASSERT(credit_in_range,
                (credit_next[index] >= 0) && (credit_next[index] <= int'(CreditsPerSource)), clk_i,
                rst_ni)
    `BHR_ASSERT(owed_in_range,
                (owed_next[index] >= 0) && (owed_next[index] <= int'(CreditsPerSource)), clk_i,
                rst_ni)
  end

endmodule
