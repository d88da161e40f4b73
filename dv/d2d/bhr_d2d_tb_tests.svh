// Die-to-die link tests

  // Reset both sides, check the first access after reset, and wait for link-up and traffic
  task automatic bring_up();
    device_reset(5);
    fork
      expect_read(SideA, RegId, IdMagicVersion | 32'd4, "ID in the first cycle after reset");
      expect_read(SideB, RegId, IdMagicVersion | 32'd5, "ID in the first cycle after reset");
    join
    wait_up(300);
    cycles(2 * RingDelay);
  endtask

  // Set a side's retry limit and acknowledgement timeout
  task automatic configure(int unsigned side, int unsigned retry_limit, int unsigned timeout);
    apb_write(side, RegCtrl, 32'h1 | (retry_limit << 8));
    apb_write(side, RegAckTimeout, timeout);
  endtask

  // Finish a test that kept the link up: drain, counters, status
  task automatic finish_clean();
    drain_and_check(4000);
    check_counters();
    check_quiet();
  endtask

  task automatic expect_equal(longint seen, longint expected, string what);
    if (seen != expected)
      fail($sformatf("%0d: %s is %0d, expected %0d", now, what, seen, expected));
    else $display("%0d: %s is %0d as expected", now, what, seen);
  endtask

  // Check a side that went down: status, error log, interrupt, and the two idle directions
  task automatic check_down(int unsigned side, link_down_e cause, int unsigned retries);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] log_value;
    cycles(4);
    if (link_up[side]) fail($sformatf("%0d: side %0d still up", now, side));
    read_status(side, status);
    if (status[1:0] !== 2'b10 || status[3:2] !== cause) begin
      fail($sformatf(
           "%0d: side %0d STATUS %h, expected down with cause %0d", now, side, status, cause));
    end
    apb_read(side, RegErrLog, log_value);
    if (log_value[31] !== 1'b1 || log_value[3:2] !== cause) begin
      fail($sformatf(
           "%0d: side %0d ERR_LOG %h, expected valid with cause %0d", now, side, log_value, cause));
    end
    if (cause == DOWN_RETRY_LIMIT && timer_exact[side]
        && (!predicted_down[side] || log_value[15:8] != predicted_retries[side])) begin
      fail($sformatf(
           "%0d: side %0d ERR_LOG retry count %0d, the timer reference gives %0d (down %0d)",
           now,
           side,
           log_value[15:8],
           predicted_retries[side],
           predicted_down[side]
           ));
    end
    if (cause == DOWN_RETRY_LIMIT && log_value[15:8] != retries) begin
      fail(
          $sformatf(
          "%0d: side %0d ERR_LOG retry count %0d, expected %0d", now, side, log_value[15:8], retries
          ));
    end
    if (log_value[23:16] != ref_expected[side] % SeqSpace) begin
      fail($sformatf(
           "%0d: side %0d ERR_LOG ack %0d, its receiver expects %0d",
           now,
           side,
           log_value[23:16],
           ref_expected[side] % SeqSpace
           ));
    end
    if (!irq[side]) fail($sformatf("%0d: side %0d raised no interrupt for link down", now, side));
    $display("%0d: side %0d down, STATUS %h, ERR_LOG %h", now, side, status, log_value);
  endtask

  // ---------------------------------------------------------------------------------------------

  // No errors: latency of a beat across the pair, then a backlog drained one flit a cycle
  task automatic test_clean();
    longint worst;
    int unsigned bubbles[Sides];
    bring_up();
    cycles(2 * RingDelay);
    for (int unsigned side = 0; side < Sides; side++) bubbles[side] = ref_count[side].bubbles;
    measure_latency = 1'b1;
    cycles(3000);
    measure_latency = 1'b0;
    for (int unsigned side = 0; side < Sides; side++) begin
      expect_equal(ref_count[side].bubbles - bubbles[side], 0, $sformatf(
                   "bubbles handed out by side %0d after the first lap", side));
    end
    worst = (latency_max[SideA] > latency_max[SideB]) ? latency_max[SideA] : latency_max[SideB];
    $display("MEASURE d2d_beat_latency %0d %0d", worst, ChannelDelay + LinkStagesMax);
    if (worst > ChannelDelay + LinkStagesMax) begin
      fail($sformatf(
           "beat latency %0d cycles, at most %0d allowed with a %0d-cycle channel",
           worst,
           ChannelDelay + LinkStagesMax,
           ChannelDelay
           ));
    end
    if (worst == 0) fail("no latency measured");
    for (int unsigned side = 0; side < Sides; side++) begin
      int unsigned sent_before;
      hold_ready_low[side] = 1'b1;
      cycles(44);
      $display("%0d: side %0d holds %0d pairs after a 44-cycle stall", now, side, pairs_waiting(
               side));
      sent_before = ref_count[side].pairs_sent;
      backlog_check[side] = 1'b1;
      hold_ready_low[side] = 1'b0;
      cycles(60);
      backlog_check[side] = 1'b0;
      $display("MEASURE d2d_backlog_idle_cycles %0d 0", idle_in_backlog[side]);
      if (idle_in_backlog[side] != 0) begin
        fail($sformatf(
             "side %0d sent no pair in %0d cycles while a backlog waited",
             side,
             idle_in_backlog[side]
             ));
      end
      $display("%0d: side %0d sent %0d pairs in the 60 cycles after the stall", now, side,
               ref_count[side].pairs_sent - sent_before);
      cycles(200);
    end
    finish_clean();
  endtask

  // Register reset values, masks, pslverr, counters against the reference, freeze and clear
  task automatic test_regs(logic masks_early);
    logic [ApbDataW-1:0] value;
    logic error;
    logic [ApbAddrW-1:0] unmapped[6] = '{12'h01C, 12'h040, 12'h044, 12'h100, 12'h800, 12'hFFC};
    logic [ApbAddrW-1:0] read_only[9] = '{
        RegId,
        RegStatus,
        RegErrLog,
        RegCntPairsSent,
        RegCntCrcErrors,
        RegCntNaks,
        RegCntReplays,
        RegCntDuplicates,
        RegBufHwm
    };
    device_reset(5);
    for (int unsigned side = 0; side < Sides; side++) begin
      expect_read(side, RegId, IdMagicVersion | (4 + side), "ID");
      expect_read(side, RegCtrl, CtrlReset, "CTRL after reset");
      expect_read(side, RegAckTimeout, 32'd64, "ACK_TIMEOUT after reset");
      expect_read(side, RegIrqStatus, 32'd0, "IRQ_STATUS after reset");
      expect_read(side, RegIrqEnable, 32'd1, "IRQ_ENABLE after reset");
      expect_read(side, RegErrLog, 32'd0, "ERR_LOG after reset");
      expect_read(side, RegCntCtrl, 32'd0, "CNT_CTRL after reset");
      expect_read(side, RegCntPairsSent, 32'd0, "CNT_PAIRS_SENT after reset");
      expect_read(side, RegCntCrcErrors, 32'd0, "CNT_CRC_ERRORS after reset");
      expect_read(side, RegCntNaks, 32'd0, "CNT_NAKS after reset");
      expect_read(side, RegCntReplays, 32'd0, "CNT_REPLAYS after reset");
      expect_read(side, RegCntDuplicates, 32'd0, "CNT_DUPLICATES after reset");
      expect_read(side, RegBufHwm, 32'd0, "BUF_HWM after reset");
    end
    if (!masks_early) wait_up(300);

    // Field masks, in traffic or before the first pair is sent
    for (int unsigned side = 0; side < Sides; side++) begin
      apb_write(side, RegCtrl, 32'hFFFF_FFFF);
      expect_read(side, RegCtrl, 32'h0000_FF01, "CTRL written with ones");
      apb_write(side, RegCtrl, CtrlReset);
      apb_write(side, RegAckTimeout, 32'hFFFF_FFFF);
      expect_read(side, RegAckTimeout, 32'h0000_0FFF, "ACK_TIMEOUT written with ones");
      apb_write(side, RegAckTimeout, 32'h0);
      expect_read(side, RegAckTimeout, 32'h0, "ACK_TIMEOUT written with zero");
      apb_write(side, RegAckTimeout, 32'd64);
      apb_write(side, RegIrqEnable, 32'hFFFF_FFFF);
      expect_read(side, RegIrqEnable, 32'h7, "IRQ_ENABLE written with ones");
      apb_write(side, RegIrqEnable, 32'h1);
      expect_read(side, RegId, IdMagicVersion | (4 + side), "ID");
    end
    if (masks_early) wait_up(300);

    // Unmapped addresses, read and write
    for (int unsigned side = 0; side < Sides; side++) begin
      foreach (unmapped[i]) begin
        apb_access(side, 1'b0, unmapped[i], '0, value, error);
        if (error !== 1'b1)
          fail($sformatf("side %0d read of %h gave no pslverr", side, unmapped[i]));
        if (value !== '0)
          fail($sformatf("side %0d read of %h gave %h, not zero", side, unmapped[i], value));
        apb_access(side, 1'b1, unmapped[i], 32'hFFFF_FFFF, value, error);
        if (error !== 1'b1)
          fail($sformatf("side %0d write to %h gave no pslverr", side, unmapped[i]));
      end
      foreach (read_only[i]) begin
        logic [ApbDataW-1:0] before_write;
        apb_read(side, read_only[i], before_write);
        apb_access(side, 1'b1, read_only[i], 32'hFFFF_FFFF, value, error);
        if (error !== 1'b0)
          fail($sformatf("side %0d write to read-only %h gave pslverr", side, read_only[i]));
        if (read_only[i] inside {RegId, RegErrLog, RegBufHwm}) begin
          expect_read(side, read_only[i], before_write, "read-only register after a write");
        end
      end
      apb_access(side, 1'b0, RegStatus, '0, value, error);
      if (error !== 1'b0 || value[0] !== 1'b1) begin
        fail($sformatf("side %0d STATUS %h (pslverr %0d) after link-up", side, value, error));
      end
    end

    // Counters against the reference while traffic runs with a few errors
    cycles(2 * RingDelay);
    flip_rate[SideA] = 100;
    flip_rate[SideB] = 100;
    cycles(3000);
    stop_errors();
    cycles(300);
    exact_replays = 1'b0;
    check_counters();

    // Freeze holds every counter
    begin
      logic [ApbDataW-1:0] frozen_sent[Sides];
      logic [ApbDataW-1:0] frozen_bubbles[Sides];
      logic [ApbDataW-1:0] frozen_crc[Sides];
      for (int unsigned side = 0; side < Sides; side++) apb_write(side, RegCntCtrl, 32'h1);
      expect_read(SideA, RegCntCtrl, 32'h1, "CNT_CTRL frozen");
      for (int unsigned side = 0; side < Sides; side++) begin
        apb_read(side, RegCntPairsSent, frozen_sent[side]);
        apb_read(side, RegCntBubbles, frozen_bubbles[side]);
        apb_read(side, RegCntCrcErrors, frozen_crc[side]);
      end
      flip_rate[SideA] = 200;
      cycles(500);
      stop_errors();
      cycles(200);
      for (int unsigned side = 0; side < Sides; side++) begin
        expect_read(side, RegCntPairsSent, frozen_sent[side], "CNT_PAIRS_SENT while frozen");
        expect_read(side, RegCntBubbles, frozen_bubbles[side], "CNT_BUBBLES while frozen");
        expect_read(side, RegCntCrcErrors, frozen_crc[side], "CNT_CRC_ERRORS while frozen");
      end
    end

    // Clear, self-clearing, then counting again from zero
    for (int unsigned side = 0; side < Sides; side++) begin
      apb_write(side, RegCntCtrl, 32'h2);
      @(negedge clk);
      ref_count[side] = '{default: 0};
      naks_seen[side] = 0;
      replays_seen[side] = 0;
      predicted_replays[side] = 0;
      held_max[side] = pairs_held(side);
      expect_read(side, RegCntCtrl, 32'h0, "CNT_CTRL after clear");
    end
    expect_read(SideA, RegCntCrcErrors, 32'h0, "CNT_CRC_ERRORS after clear");
    expect_read(SideB, RegCntCrcErrors, 32'h0, "CNT_CRC_ERRORS after clear");
    cycles(1000);
    finish_clean();
  endtask

  // One bad CRC on a DATA flit and one on an IDLE flit in each direction
  task automatic test_crc_error();
    bring_up();
    for (int unsigned side = 0; side < Sides; side++) begin
      int unsigned replays;
      int unsigned naks;
      replays = replays_seen[side];
      naks = ref_count[1-side].naks;
      plant(side, ErrWeight, 1, 1, KindsData);
      cycles(300);
      expect_equal(replays_seen[side] - replays, 1, $sformatf(
                   "side %0d go-backs after a bad DATA flit", side));
      expect_equal(ref_count[1-side].naks - naks, 1, $sformatf("side %0d NAKs asked for", 1 - side
                   ));
      plant(side, ErrWeight, 2, 1, KindsIdle);
      cycles(300);
    end
    finish_clean();
  endtask

  // A DATA flit lost in each direction, found by the gap at the next one
  task automatic test_lost_flit();
    bring_up();
    for (int unsigned side = 0; side < Sides; side++) begin
      int unsigned replays;
      replays = replays_seen[side];
      plant(side, ErrDrop, 0, 1, KindsData);
      cycles(300);
      expect_equal(replays_seen[side] - replays, 1, $sformatf(
                   "side %0d go-backs after a lost DATA flit", side));
      plant(side, ErrDrop, 0, 3, KindsData);
      cycles(300);
    end
    begin
      int unsigned bubbles[Sides];
      cycles(2000);
      for (int unsigned side = 0; side < Sides; side++) bubbles[side] = ref_count[side].bubbles;
      cycles(500);
      for (int unsigned side = 0; side < Sides; side++) begin
        expect_equal(ref_count[side].bubbles - bubbles[side], 0, $sformatf(
                     "bubbles from side %0d once the replays have drained", side));
      end
    end
    finish_clean();
  endtask

  // IDLE flits carrying acknowledgements lost: the next flit's ack recovers, no go-back, no NAK
  task automatic test_lost_ack();
    bring_up();
    for (int unsigned side = 0; side < Sides; side++) begin
      plant(side, ErrDrop, 0, 1, KindsIdle);
      cycles(100);
      plant(side, ErrDrop, 0, 6, KindsIdle);
      cycles(200);
    end
    expect_equal(replays_seen[SideA] + replays_seen[SideB], 0,
                 "go-backs after lost acknowledgements");
    expect_equal(ref_count[SideA].naks + ref_count[SideB].naks, 0,
                 "NAKs after lost acknowledgements");
    finish_clean();
  endtask

  // Duplicates across the sequence wrap: a full window accepted by the peer, every reverse flit
  // corrupted until the timer expires, and the whole window resent and discarded without a NAK
  task automatic test_duplicate();
    int unsigned duplicates;
    int unsigned replays;
    bring_up();
    configure(SideA, 8, 100);
    configure(SideB, 255, 64);
    cycles(200);
    while ((max_sent_abs[SideA] + 1) % SeqSpace != SeqSpace - 12) @(posedge clk);
    duplicates = ref_count[SideB].duplicates;
    replays = replays_seen[SideA];
    corrupt_all[SideB] = 1'b1;
    while (replays_seen[SideA] == replays && !down_seen[SideA]) @(posedge clk);
    $display("%0d: side 0 went back at index %0d with %0d unacknowledged", now,
             last_data_abs[SideA], max_sent_abs[SideA] + 1 - ack_abs[SideA]);
    cycles(LinkUnackMax + 8);
    corrupt_all[SideB] = 1'b0;
    cycles(200);
    expect_equal(ref_count[SideB].duplicates - duplicates, LinkUnackMax,
                 "duplicates discarded by side 1 across the wrap");
    expect_equal(naks_seen[SideB], 0, "NAKs from side 1 while it received duplicates");
    if (down_seen[SideA] || down_seen[SideB]) fail("link went down on duplicates");
    exact_replays = 1'b0;
    finish_clean();
  endtask

  // Acknowledgements stalled by bad CRCs on the reverse direction until the transmitter times out
  // and resends: one NAK, no NAK storm, no link down
  task automatic test_lr2_long();
    bring_up();
    configure(SideA, 8, 16);
    configure(SideB, 255, 64);
    cycles(200);
    corrupt_all[SideB] = 1'b1;
    cycles(45);
    corrupt_all[SideB] = 1'b0;
    cycles(400);
    $display("%0d: side 0 went back %0d times, side 1 discarded %0d duplicates", now,
             replays_seen[SideA], ref_count[SideB].duplicates);
    if (replays_seen[SideA] == 0) fail("side 0 never timed out");
    if (ref_count[SideB].duplicates == 0) fail("no duplicate reached side 1");
    expect_equal(naks_seen[SideA], 1, "NAKs from side 0");
    expect_equal(naks_seen[SideB], 0, "NAKs from side 1");
    if (down_seen[SideA] || down_seen[SideB]) fail("link went down");
    exact_replays = 1'b0;
    finish_clean();
  endtask

  // Transmit ready withheld on each side: short, long and 200-cycle stalls
  task automatic test_phy_stall();
    bring_up();
    for (int unsigned side = 0; side < Sides; side++) begin
      short_stall_pm[side] = 150;
      cycles(1500);
      short_stall_pm[side] = 0;
      cycles(100);
      for (int unsigned length = 50; length <= 200; length += 150) begin
        stall_left[side] = length;
        cycles(length + 300);
      end
      if (down_seen[SideA] || down_seen[SideB]) fail("link went down on a PHY stall");
    end
    exact_replays = 1'b0;
    finish_clean();
  endtask

  // The peer's PHY withholds ready for 200 cycles: the transmitter stops at the unacknowledged
  // limit, and its timer and retry count hold, so even a retry limit of 0 keeps the link up
  task automatic test_unack_limit();
    logic        [ApbDataW-1:0] status;
    logic        [ApbDataW-1:0] hwm;
    int unsigned                replays;
    bring_up();
    configure(SideA, 0, 64);
    cycles(200);
    replays = replays_seen[SideA];
    hold_ready_low[SideB] = 1'b1;
    cycles(180);
    read_status(SideA, status);
    $display("%0d: side 0 STATUS %h during the stall, reference %0d unacknowledged, %0d waiting",
             now, status, max_sent_abs[SideA] + 1 - ack_abs[SideA], pairs_waiting(SideA));
    expect_equal(status[15:8], LinkUnackMax, "unacknowledged pairs at the limit");
    expect_equal(max_sent_abs[SideA] + 1 - ack_abs[SideA], LinkUnackMax,
                 "reference unacknowledged pairs");
    expect_equal(status[23:16], pairs_waiting(SideA), "pairs waiting to be sent");
    cycles(20);
    hold_ready_low[SideB] = 1'b0;
    cycles(400);
    expect_equal(replays_seen[SideA] - replays, 0, "go-backs of side 0 over the stall");
    expect_equal(link_up[SideA], 1, "side 0 up after the stall");
    apb_read(SideA, RegBufHwm, hwm);
    $display("%0d: side 0 BUF_HWM %0d, reference held at most %0d", now, hwm, held_max[SideA]);
    apb_write(SideA, RegCtrl, CtrlReset);
    finish_clean();
  endtask

  // Retry count held while the reverse direction delivers nothing, then the retry limit reached
  task automatic test_timer_hold();
    int unsigned replays;
    logic [ApbDataW-1:0] count;
    bring_up();
    configure(SideA, 3, 16);
    configure(SideB, 255, 64);
    cycles(200);
    corrupt_all[SideB] = 1'b1;
    while (replays_seen[SideA] < 2 && !down_seen[SideA]) @(posedge clk);
    hold_ready_low[SideB] = 1'b1;
    replays = replays_seen[SideA];
    $display("%0d: side 0 went back twice, its peer's PHY now withholds ready", now);
    cycles(200);
    expect_equal(replays_seen[SideA], replays, "side 0 go-backs while nothing arrives");
    apb_read(SideA, RegCntReplays, count);
    expect_equal(count, replays, "side 0 CNT_REPLAYS while nothing arrives");
    expect_equal(link_up[SideA], 1, "side 0 up while nothing arrives");
    hold_ready_low[SideB] = 1'b0;
    wait_down(SideA, 2000);
    corrupt_all[SideB] = 1'b0;
    check_down(SideA, DOWN_RETRY_LIMIT, 4);
    apb_read(SideA, RegCntReplays, count);
    expect_equal(count, 3, "side 0 CNT_REPLAYS at the retry limit");
    expect_equal(replays_seen[SideA], 3, "side 0 go-backs seen at the retry limit");
    recover();
  endtask

  // Retry limit reached with every acknowledgement lost: log, status, interrupt and its clearing
  task automatic test_retry_limit();
    logic [ApbDataW-1:0] value;
    bring_up();
    configure(SideA, 2, 16);
    configure(SideB, 255, 64);
    cycles(200);
    expect_read(SideA, RegErrLog, 32'h0, "ERR_LOG while up");
    if (irq[SideA]) fail("interrupt raised while up");
    corrupt_all[SideB] = 1'b1;
    wait_down(SideA, 2000);
    corrupt_all[SideB] = 1'b0;
    check_down(SideA, DOWN_RETRY_LIMIT, 3);
    expect_read(SideA, RegCntReplays, 32'd2, "CNT_REPLAYS at the retry limit");
    cycles(100);
    expect_equal(link_up[SideA], 0, "side 0 link up after going down");
    expect_read(SideA, RegIrqStatus, 32'h7, "IRQ_STATUS after down");
    apb_write(SideA, RegIrqStatus, 32'h1);
    expect_read(SideA, RegIrqStatus, 32'h6, "IRQ_STATUS after clearing link down");
    cycles(1);
    expect_equal(irq[SideA], 0, "interrupt with link down cleared");
    apb_write(SideA, RegIrqEnable, 32'h2);
    cycles(1);
    expect_equal(irq[SideA], 1, "interrupt with CRC error enabled");
    apb_write(SideA, RegIrqStatus, 32'h6);
    expect_read(SideA, RegIrqStatus, 32'h0, "IRQ_STATUS after clearing all");
    cycles(1);
    expect_equal(irq[SideA], 0, "interrupt after clearing all");
    apb_read(SideA, RegErrLog, value);
    if (value[31] !== 1'b1) fail("ERR_LOG lost its entry");
    recover();
  endtask

  // A retry limit near the top of its range, with every flit lost after one pair is sent. The
  // link goes down at go-back limit + 1 with ERR_LOG saturated at 255.
  task automatic test_retry_limit_high(int unsigned limit);
    int unsigned retries;
    bring_up();
    drain = 1'b1;
    cycles(4 * RingDelay);
    configure(SideA, limit, 2);
    configure(SideB, 255, 64);
    corrupt_all[SideA] = 1'b1;
    corrupt_all[SideB] = 1'b1;
    cycles(8);
    inject_pair[SideA] = 1'b1;
    $display("%0d: every flit lost, one pair sent by side 0 with a retry limit of %0d", now, limit);
    wait_down(SideA, 8 * (limit + 1) + 200);
    corrupt_all[SideA] = 1'b0;
    corrupt_all[SideB] = 1'b0;
    retries = (limit + 1 > 255) ? 255 : limit + 1;
    check_down(SideA, DOWN_RETRY_LIMIT, retries);
    expect_read(SideA, RegCntReplays, limit, "CNT_REPLAYS at the retry limit");
    expect_equal(replays_seen[SideA], limit, "side 0 go-backs seen at the retry limit");
    expect_equal(link_up[SideB], 1, "side 1 up with nothing of its own to resend");
    recover();
  endtask

  // A good INIT arriving at a side that is up: reset one side alone in mid-traffic
  task automatic test_peer_restart(int unsigned restarted);
    int unsigned peer;
    peer = 1 - restarted;
    bring_up();
    cycles(500);
    reset_assert(restarted);
    cycles(10);
    reset_release(restarted);
    expect_read(restarted, RegId, IdMagicVersion | (4 + restarted),
                "ID in the first cycle after its reset");
    wait_down(peer, 200);
    expect_equal(expect_cause[peer], DOWN_PEER_RESTART, "INIT seen by the peer while up");
    check_down(peer, DOWN_PEER_RESTART, 0);
    cycles(300);
    expect_equal(link_up[restarted], 0, "restarted side up without its peer");
    recover();
  endtask

  task automatic wait_down(int unsigned side, int unsigned limit);
    longint deadline;
    deadline = now + limit;
    while (!down_seen[side] && now < deadline) @(posedge clk);
    if (!down_seen[side])
      fail($sformatf("%0d: side %0d not down after %0d cycles", now, side, limit));
  endtask

  // Reset the device after a link went down, then run traffic to the end
  task automatic recover();
    stop_errors();
    device_reset(5);
    fork
      expect_read(SideA, RegStatus, 32'h0, "STATUS in the first cycle after the device reset");
      expect_read(SideB, RegErrLog, 32'h0, "ERR_LOG in the first cycle after the device reset");
    join
    wait_up(300);
    for (int unsigned side = 0; side < Sides; side++) begin
      expect_read(side, RegCntReplays, 32'h0, "CNT_REPLAYS after the device reset");
      expect_read(side, RegIrqStatus, 32'h0, "IRQ_STATUS after the device reset");
      expect_read(side, RegCtrl, CtrlReset, "CTRL after the device reset");
    end
    cycles(2000);
    finish_clean();
  endtask

  // One side out of reset first, the other later
  task automatic test_linkup_order(int unsigned first);
    int unsigned second;
    second = 1 - first;
    reset_assert(SideA);
    reset_assert(SideB);
    frozen[SideA] = 1'b0;
    frozen[SideB] = 1'b0;
    cycles(5);
    reset_release(first);
    cycles(150);
    if (link_up[first]) fail($sformatf("side %0d up alone", first));
    reset_release(second);
    expect_read(second, RegId, IdMagicVersion | (4 + second), "ID in the first cycle after reset");
    wait_up(200);
    cycles(2000);
    finish_clean();
  endtask

  // One side disabled until the other has waited, then enabled
  task automatic test_linkup_enable();
    device_reset(5);
    apb_write(SideB, RegCtrl, CtrlReset & ~32'h1);
    cycles(300);
    if (link_up[SideA] || link_up[SideB]) fail("link up with side 1 disabled");
    apb_write(SideB, RegCtrl, CtrlReset);
    wait_up(200);
    cycles(2000);
    finish_clean();
  endtask

  // Corruptions of every weight the CRC covers, and bursts of every length up to 32 bits
  task automatic test_crc_plant(int unsigned weight_count, int unsigned burst_count);
    int unsigned start_count[Sides];
    bring_up();
    for (int unsigned side = 0; side < Sides; side++)
      start_count[side] = ref_count[1-side].crc_errors;
    for (int unsigned weight = 1; weight <= 3; weight++) begin
      for (int unsigned i = 0; i < weight_count; i++) begin
        plant(i % 2, ErrWeight, weight, 1, KindsAny);
        cycles(12 + $urandom_range(24));
      end
      $display("%0d: %0d flits with %0d bits flipped planted", now, weight_count, weight);
    end
    for (int unsigned length = 2; length <= BurstMax; length++) begin
      for (int unsigned i = 0; i < burst_count; i++) begin
        plant(i % 2, ErrBurst, length, 1, KindsAny);
        cycles(12 + $urandom_range(24));
      end
    end
    $display("%0d: %0d bursts of each length 2 to %0d planted", now, burst_count, BurstMax);
    cycles(200);
    for (int unsigned side = 0; side < Sides; side++) begin
      expect_equal(ref_count[1-side].crc_errors - start_count[side], planted[side], $sformatf(
                   "flits from side %0d rejected by the reference", side));
    end
    exact_replays = 1'b0;
    finish_clean();
    for (int unsigned side = 0; side < Sides; side++) begin
      expect_read(1 - side, RegCntCrcErrors, planted[side],
                  "CNT_CRC_ERRORS against the planted errors");
    end
  endtask

  // Acknowledgement timeout of 0 acts as 1
  task automatic test_timeout_zero();
    int unsigned delivered;
    bring_up();
    drain = 1'b1;
    cycles(4 * RingDelay);
    configure(SideA, 3, 0);
    configure(SideB, 255, 64);
    expect_read(SideA, RegAckTimeout, 32'h0, "ACK_TIMEOUT written with zero");
    corrupt_all[SideB] = 1'b1;
    cycles(8);
    inject_pair[SideA] = 1'b1;
    delivered = 0;
    while (!down_seen[SideA] && delivered < 200) begin
      @(posedge clk);
      if (rx_valid[SideA]) delivered++;
    end
    corrupt_all[SideB] = 1'b0;
    $display("MEASURE d2d_timeout_zero_flits %0d 16", delivered);
    if (delivered > 16)
      fail($sformatf("retry limit 3 at a timeout of 0 took %0d flits", delivered));
    check_down(SideA, DOWN_RETRY_LIMIT, 4);
    recover();
  endtask

  // Errors and stalls together on fixed seeds
  task automatic test_random();
    int unsigned span;
    bring_up();
    for (int unsigned side = 0; side < Sides; side++) begin
      configure(side, 8, $urandom_range(128, 24));
      flip_rate[side] = $urandom_range(80, 20);
      drop_rate[side] = $urandom_range(30, 5);
      short_stall_pm[side] = $urandom_range(40, 5);
      long_stall_pm[side] = 1;
    end
    swap_pm = 40;
    exact_replays = 1'b0;
    if (!$value$plusargs("cycles=%d", span)) span = 20000;
    if (test_name == "sweep") span = 4000;
    for (int unsigned done = 0; done < span; done += 1000) begin
      cycles(1000);
      $display("%0d: %0d and %0d pairs delivered, %0d and %0d errors planted so far", now,
               out_next[SideA], out_next[SideB], planted[SideA], planted[SideB]);
    end
    if (down_seen[SideA] || down_seen[SideB]) fail("link went down in the random run");
    swap_pm = 0;
    finish_clean();
  endtask

  // Several directed tests and a short random run in one simulation, for the mutant runs
  task automatic test_sweep();
    string names[] = '{
        "regs_early",
        "crc_error",
        "lost_flit",
        "unack_limit",
        "timer_hold",
        "restart_b",
        "linkup_enable",
        "disable",
        "own_stall",
        "random"
    };
    foreach (names[i]) begin
      $display("%0d: sweep runs %s", now, names[i]);
      exact_replays = 1'b1;
      hwm_checked   = 1'b1;
      run_test(names[i]);
    end
  endtask

  // Own PHY stall of 2,000 cycles with acknowledgements flowing, timeout 1 and retry limit 0
  task automatic test_own_stall();
    bring_up();
    drain = 1'b1;
    cycles(4 * RingDelay);
    inject_hold[SideA] = 1'b1;
    inject_pair[SideA] = 1'b1;
    while (stall_from[SideA] == 0 || now < stall_from[SideA] + 2) @(posedge clk);
    if (!(tx_valid[SideA] && tx_flit[SideA].hdr.kind == FLIT_DATA)) begin
      fail("side 0 holds no DATA flit at the start of its stall");
    end

    // The pair counts toward the timer in the cycle it gets its number, before the PHY refuses it,
    // so the short timeout and zero retry limit are set once the flit is held
    configure(SideA, 0, 1);
    cycles(2000);
    expect_equal(link_up[SideA], 1, "side 0 up after its own 2000-cycle PHY stall");
    apb_write(SideA, RegCtrl, CtrlReset);
    apb_write(SideA, RegAckTimeout, 32'd64);
    stall_from[SideA] = 0;
    cycles(500);
    if (down_seen[SideA] || down_seen[SideB]) fail("link went down after an own PHY stall");
    finish_clean();
  endtask

  // Ring inputs of the two sides in opposite phases: framing follows from reset, data still flows
  task automatic test_framing();
    phase[SideB] = 1'b1;
    bring_up();
    cycles(2000);
    finish_clean();
  endtask

  // Rings that no stamp reaches before link-up: each receiver runs its own phase from reset
  task automatic test_own_phase();
    no_stamp[SideA] = 1'b1;
    no_stamp[SideB] = 1'b1;
    hold_ready_low[SideA] = 1'b1;
    hold_ready_low[SideB] = 1'b1;
    device_reset(5);
    cycles(40);
    $display("%0d: receivers ran their own phase for %0d and %0d cycles after reset", now,
             since_reset[SideA], since_reset[SideB]);

    // Bring the stamp in where the receivers put no head, then let the link come up
    no_stamp[SideA] = 1'b0;
    no_stamp[SideB] = 1'b0;
    cycles(4);
    hold_ready_low[SideA] = 1'b0;
    hold_ready_low[SideB] = 1'b0;
    wait_up(300);
    cycles(1000);
    finish_clean();
  endtask

  // Clearing CTRL.enable while up takes the link down
  task automatic test_disable();
    bring_up();
    cycles(300);
    apb_write(SideA, RegCtrl, CtrlReset & ~32'h1);
    wait_down(SideA, 20);
    check_down(SideA, DOWN_DISABLED, 0);
    cycles(300);
    expect_equal(link_up[SideB], 1, "side 1 up while its peer sends nothing");
    recover();
  endtask

  // LR-2: timeout 4, eight pairs unacknowledged, reverse flits corrupted for ten cycles
  task automatic test_lr2();
    int unsigned replays;
    bring_up();
    configure(SideA, 8, 4);
    configure(SideB, 255, 64);
    cycles(200);
    hold_ready_low[SideB] = 1'b1;
    while (max_sent_abs[SideA] + 1 - ack_abs[SideA] < 8) @(posedge clk);
    replays = replays_seen[SideA];
    hold_ready_low[SideB] = 1'b0;
    corrupt_all[SideB] = 1'b1;
    cycles(10);
    corrupt_all[SideB] = 1'b0;
    // A timeout shorter than the round trip keeps expiring after each replay, so go-backs go on
    for (int unsigned window = 0; window < 6; window++) begin
      int unsigned start_count;
      start_count = replays_seen[SideA];
      cycles(100);
      $display("%0d: side 0 went back %0d times in the last 100 cycles", now,
               replays_seen[SideA] - start_count);
    end
    $display("%0d: side 0 went back %0d times, side 1 discarded %0d duplicates", now,
             replays_seen[SideA] - replays, ref_count[SideB].duplicates);
    if (replays_seen[SideA] == replays) fail("side 0 never timed out");
    if (ref_count[SideB].duplicates == 0) fail("no duplicate reached side 1");
    expect_equal(naks_seen[SideB], 0, "NAKs from side 1");
    if (down_seen[SideA] || down_seen[SideB]) fail("link went down");
    exact_replays = 1'b0;
    finish_clean();
  endtask

  // Acknowledgements arriving during a replay move the replay point past freed pairs
  task automatic test_ack_in_replay();
    int unsigned replays;
    bring_up();
    configure(SideA, 8, 4);
    configure(SideB, 255, 64);
    cycles(200);
    for (int unsigned round = 0; round < 20; round++) begin
      replays = replays_seen[SideA];
      corrupt_all[SideB] = 1'b1;
      while (replays_seen[SideA] == replays && !down_seen[SideA]) @(posedge clk);
      corrupt_all[SideB] = 1'b0;
      cycles(60 + $urandom_range(40));
    end
    if (down_seen[SideA] || down_seen[SideB]) fail("link went down");
    exact_replays = 1'b0;
    finish_clean();
  endtask

  // A corrupted IDLE flit on an idle link draws a NAK with nothing to resend
  task automatic test_nak_idle();
    logic [ApbDataW-1:0] replays;
    bring_up();
    drain = 1'b1;
    cycles(4 * RingDelay);
    apb_read(SideA, RegCntReplays, replays);
    plant(SideA, ErrWeight, 1, 1, KindsIdle);
    cycles(40);
    expect_equal(naks_seen[SideB], 1, "NAKs from side 1 for a corrupted IDLE flit");
    expect_read(SideA, RegCntReplays, replays,
                "CNT_REPLAYS of side 0 after a NAK with nothing to resend");
    inject_pair[SideA] = 1'b1;
    while (inject_pair[SideA]) @(posedge clk);
    cycles(30);
    if (out_next[SideA] != log_base[SideA] + sent_log[SideA].size())
      fail("the next pair was not delivered");
    finish_clean();
  endtask

  // A NAK decided while the own PHY holds a flit goes out once it is taken, even if the expected
  // flit has arrived in the meantime
  // A NAK ignored with nothing to resend, then no flit from the peer while a new pair goes out
  task automatic test_nak_silence();
    logic [ApbDataW-1:0] replays;
    bring_up();
    drain = 1'b1;
    cycles(4 * RingDelay);
    apb_read(SideA, RegCntReplays, replays);

    // Lose every flit from side 1 after its NAK for a corrupted IDLE flit
    drop_after_nak[SideB] = 1'b1;
    plant(SideA, ErrWeight, 1, 1, KindsIdle);
    while (!drop_all[SideB]) @(posedge clk);
    cycles(20);
    expect_equal(naks_seen[SideB], 1, "NAKs from side 1 for a corrupted IDLE flit");

    // Send a pair that nothing acknowledges yet, and check that no go-back follows
    inject_pair[SideA] = 1'b1;
    while (inject_pair[SideA]) @(posedge clk);
    cycles(60);
    expect_equal(replays_seen[SideA], 0, "replays by side 0 with no flit since an ignored NAK");
    expect_read(SideA, RegCntReplays, replays,
                "CNT_REPLAYS of side 0 with no flit since an ignored NAK");

    drop_all[SideB] = 1'b0;
    cycles(100);
    finish_clean();
  endtask

  task automatic test_nak_held();
    bring_up();
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned naks;
      naks = naks_seen[SideA];
      while (!(tx_valid[SideB] && tx_flit[SideB].hdr.kind == FLIT_IDLE)) @(posedge clk);
      stall_left[SideA] = 12;
      plant(SideB, ErrWeight, 1, 1, KindsIdle);
      cycles(40);
      expect_equal(naks_seen[SideA] - naks, 1, "NAKs sent by side 0 after its PHY held");
    end
    exact_replays = 1'b0;
    finish_clean();
  endtask

  // PHY ready withheld once the first pair after link-up has entered, before it reaches the peer.
  // The peer hands out empty pairs for longer, so the ring keeps half the delay in extra pairs.
  task automatic test_first_lap();
    int unsigned delay_cycles;
    delay_cycles = 12;
    device_reset(5);
    wait_up(300);
    while (sent_log[SideA].size() == 0) @(posedge clk);
    stall_left[SideA] = delay_cycles;
    cycles(2000);
    $display("%0d: empty pairs at link-up: %0d from side 0, %0d from side 1", now,
             initial_empties[SideA], initial_empties[SideB]);
    if (initial_empties[SideB] < initial_empties[SideA] + delay_cycles / 2 - 1
        || initial_empties[SideB] > initial_empties[SideA] + delay_cycles / 2 + 1) begin
      fail($sformatf(
           "side 1 created %0d real pairs at link-up, side 0 %0d, after a %0d-cycle delay",
           initial_empties[SideB],
           initial_empties[SideA],
           delay_cycles
           ));
    end
    finish_clean();
  endtask

  task automatic run_test(string name);
    case (name)
      "clean": test_clean();
      "regs": test_regs(1'b0);
      "regs_early": test_regs(1'b1);
      "crc_error": test_crc_error();
      "lost_flit": test_lost_flit();
      "lost_ack": test_lost_ack();
      "duplicate": test_duplicate();
      "lr2": test_lr2();
      "lr2_long": test_lr2_long();
      "ack_in_replay": test_ack_in_replay();
      "nak_idle": test_nak_idle();
      "nak_held": test_nak_held();
      "nak_silence": test_nak_silence();
      "first_lap": test_first_lap();
      "phy_stall": test_phy_stall();
      "unack_limit": test_unack_limit();
      "timer_hold": test_timer_hold();
      "retry_limit": test_retry_limit();
      "retry_limit_254": test_retry_limit_high(254);
      "retry_limit_255": test_retry_limit_high(255);
      "restart_a": test_peer_restart(SideA);
      "restart_b": test_peer_restart(SideB);
      "linkup_a_first": test_linkup_order(SideA);
      "linkup_b_first": test_linkup_order(SideB);
      "linkup_enable": test_linkup_enable();
      "crc_plant": test_crc_plant(200, 16);
      "timeout_zero": test_timeout_zero();
      "random": test_random();
      "sweep": test_sweep();
      "own_stall": test_own_stall();
      "framing": test_framing();
      "own_phase": test_own_phase();
      "disable": test_disable();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
