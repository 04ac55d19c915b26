    // ========================================================================
    // REQUESTS THAT MEET AT A SEAL, A TAG SEAL AND A RESET
    // ========================================================================
    localparam int MeetArrival = 10;  // hit after the start of its step or after a timer seal
    localparam int MeetAmp = 100;
    localparam int MeetTagChannel = 5;  // within its port
    localparam int MeetStuckPeriod = 200;
    localparam int MeetStuckLength = 6;
    localparam int MeetStuckSteps = 3;
    localparam int MeetStuckAmp = 90;
    localparam int MeetSettledReads = 8;  // after the release of the step whose update is read
    localparam int MeetReadSpacing = 4;
    localparam int MeetMaskLength = 7;
    localparam bit [31:0] MeetMaskLow = 3;  // MASK_ON 3, MASK_OFF 0, stuck detection off
    localparam bit [31:0] MeetMaskHigh = 100;
    localparam bit [31:0] MeetReleaseCfg = 3 | 10 << 8;  // MASK_OFF above every count
    localparam int MeetReleaseLong = 100;
    localparam int MeetReleaseShort = 1;
    localparam int MeetMaskSteps = 'b0111111;  // steps 0 to 5
    localparam int MeetReleaseSteps = 'b1110111;  // steps 0 to 2 and 4 to 6
    localparam int MeetLongLatency = 1023;
    localparam int MeetLongDelay = 1311;  // minimum for 1023, and for 96 right behind it
    localparam int MeetTriggerLatency = 600;
    localparam int MeetResetLead = 550;  // after the record push, before the trigger is due

    // Timer seal and release of a step of a window that follows the others at the same
    // HIT_LATENCY and RELEASE_DELAY, with every step shorter than the period
    function int meet_seal(int t0, int step);
      return t0 + (step + 1) * period + hit_latency;
    endfunction

    function int meet_release(int t0, int step);
      return t0 + (step + 1) * period + release_delay;
    endfunction

    // Acceptance of the hit of step + 1 that seals step when hits come MeetArrival into a step
    function int meet_hit_seal(int t0, int step);
      return t0 + (step + 1) * period + MeetArrival;
    endfunction

    function bit [15:0] meet_stuck_word(int channel);
      return RegStuckStatus + 16'(4 * (channel / 32));
    endfunction

    function bit [31:0] meet_bit(int channel);
      return 32'(1) << (channel % 32);
    endfunction

    function bit [63:0] meet_record(int index);
      bit [63:0] rec = '0;
      if (index < obs_rec.size()) void'($sscanf(obs_rec[index], "%h", rec));
      else tb_error($sformatf("record %0d not delivered", index));
      return rec;
    endfunction

    // ========================================================================
    // STUCK CLEAR AGAINST A CHANNEL THAT REACHES STUCK_STEPS
    // ========================================================================
    task meet_stuck_counts(int cycle, int events, bit stuck_irq, string what);
      bit [31:0] data;
      read_at(cycle, counter_addr("STUCK_EVENTS"), data);
      check(data == events, $sformatf(
            "%s: STUCK_EVENTS %0d with first access in cycle %0d, expected %0d", what, data,
            cycle, events));
      read_at(cycle + MeetReadSpacing, RegIrqStatus, data);
      check(data[IrqStuck] == stuck_irq, $sformatf(
            "%s: IRQ_STATUS STUCK %0d with first access in cycle %0d, expected %0d", what,
            data[IrqStuck], cycle + MeetReadSpacing, stuck_irq));
    endtask

    task meet_stuck_expect(int cycle, int channel, bit stuck, string what);
      bit [31:0] data;
      read_at(cycle, meet_stuck_word(channel), data);
      check(data[channel%32] == stuck, $sformatf(
            "%s: channel %0d stuck-masked %0d with first access in cycle %0d, expected %0d", what,
            channel, data[channel%32], cycle, stuck));
    endtask

    // irq rises between the seal and the release of the step whose update sets STUCK
    task meet_stuck_rise(int from, int seal, int released, string what);
      int rise;
      wait_until(released + 6);
      rise = irq_rise(from, released + 4);
      check(rise >= seal + 4, $sformatf(
            "%s: irq rose in cycle %0d, the seal update of cycle %0d can set STUCK from %0d", what,
            rise, seal, seal + 4));
      if (rise >= 0) expect_irq(rise, released + 5, 1, what);
      $display("MEET %s: irq rose in cycle %0d, seal %0d, release %0d", what, rise, seal,
               released);
    endtask

    function void meet_stuck_hits(int tag, int t0, int channel, int arrival);
      for (int s = 0; s < length; s++) begin
        irq_hit(tag, channel, s, MeetStuckAmp, t0 + s * period + arrival);
      end
    endfunction

    // STUCK_STEPS 3 and one amplitude on every probe channel, so a run reaches 3 in the update
    // of step 2. Window X clears two channels for that update, one in the seal cycle of step 1
    // and one in the cycle before the seal of step 2. Window Y leaves one channel alone and
    // clears another in the seal cycle of step 2, for the update of step 3. Window Z seals its
    // steps by hits and clears in the cycle of the hit that seals step 1. P = 200 puts the
    // release of step 2 before the seal of step 5, where the restarted runs reach 3.
    task test_stuck_clear_meets_new_stuck();
      int last_port_base = (num_ports - 1) * ch_per_port;
      int x_first = 1;
      int x_second = last_port_base + 1;
      int y_kept = 2;
      int y_late = 3;
      int z_channel = 4;
      int t0;
      int tag;
      int from;
      int events;
      bit [31:0] value;
      bit [63:0] rec;
      int last = MeetStuckLength - 1;
      string what;
      fork
        watch_irq();
      join_none
      bring_up(MeetStuckLength, MeetStuckPeriod);
      apb.set(RegMaskCfg, 48 | 8 << 8 | MeetStuckSteps << 16);

      // X, timer seals
      what = "X, clears in Tseal(1) and Tseal(2) - 1";
      irq_only(IrqStuck, from);
      apb.get(counter_addr("STUCK_EVENTS"), value);
      events = int'(value);
      next_window = vif.next_cycle + 16;
      tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        irq_hit(tag, x_first, s, MeetStuckAmp, t0 + s * period + hit_latency + MeetArrival);
        irq_hit(tag, x_second, s, MeetStuckAmp, t0 + s * period + hit_latency + MeetArrival);
      end
      write_at(meet_seal(t0, 1), meet_stuck_word(x_first), meet_bit(x_first));
      write_at(meet_seal(t0, 2) - 1, meet_stuck_word(x_second), meet_bit(x_second));
      meet_stuck_counts(meet_release(t0, 2) + MeetSettledReads, events, 0, {what, ", update 2"});
      meet_stuck_expect(meet_release(t0, 2) + 16, x_first, 0, {what, ", update 2"});
      meet_stuck_expect(meet_release(t0, 2) + 20, x_second, 0, {what, ", update 2"});
      check(meet_release(t0, 2) + 24 < meet_seal(t0, last), "X: reads overlap the seal of step 5");
      meet_stuck_counts(meet_release(t0, last) + MeetSettledReads, events + 2, 1,
                        {what, ", restarted runs"});
      meet_stuck_expect(meet_release(t0, last) + 16, x_first, 1, {what, ", restarted runs"});
      meet_stuck_expect(meet_release(t0, last) + 20, x_second, 1, {what, ", restarted runs"});
      meet_stuck_rise(from, meet_seal(t0, last), meet_release(t0, last), what);
      events += 2;

      // Y, timer seals
      what = "Y, no clear and a clear in Tseal(2)";
      irq_only(IrqStuck, from);
      next_window = vif.next_cycle + 16;
      tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        irq_hit(tag, y_kept, s, MeetStuckAmp, t0 + s * period + hit_latency + MeetArrival);
        irq_hit(tag, y_late, s, MeetStuckAmp, t0 + s * period + hit_latency + MeetArrival + 2);
      end
      write_at(meet_seal(t0, 2), meet_stuck_word(y_late), meet_bit(y_late));
      meet_stuck_rise(from, meet_seal(t0, 2), meet_release(t0, 2), what);
      meet_stuck_counts(meet_release(t0, last) + MeetSettledReads, events + 2, 1, what);
      meet_stuck_expect(meet_release(t0, last) + 16, y_kept, 1, what);
      meet_stuck_expect(meet_release(t0, last) + 20, y_late, 0, what);
      events += 2;

      // Z, each hit seals the step before it
      what = "Z, clear with the hit that seals step 1";
      irq_only(IrqStuck, from);
      next_window = vif.next_cycle + 16;
      tag = open_window(t0);
      meet_stuck_hits(tag, t0, z_channel, MeetArrival);
      write_at(meet_hit_seal(t0, 1), meet_stuck_word(z_channel), meet_bit(z_channel));
      meet_stuck_counts(meet_release(t0, 2) + MeetSettledReads, events, 0, {what, ", update 2"});
      meet_stuck_expect(meet_release(t0, 2) + 16, z_channel, 0, {what, ", update 2"});
      meet_stuck_counts(meet_release(t0, last) + MeetSettledReads, events + 1, 1,
                        {what, ", restarted run"});
      meet_stuck_expect(meet_release(t0, last) + 16, z_channel, 1, {what, ", restarted run"});
      meet_stuck_rise(from, meet_seal(t0, last), meet_release(t0, last), what);
      check(settings_hit_cycle(stim_lines, hit_word(tag, z_channel, 2, MeetStuckAmp)) ==
            meet_hit_seal(t0, 1), $sformatf("%s: the hit of step 2 was not accepted in cycle %0d",
                                            what, meet_hit_seal(t0, 1)));

      // Y's kept channel is masked from step 3 on, its late one in step 3 only
      drain();
      read_counters();
      check(obs_rec.size() == 3, $sformatf("%0d records, expected 3", obs_rec.size()));
      for (int w = 0; w < 3 && w < obs_rec.size(); w++) begin
        int masked = (w == 1) ? 4 : 0;
        rec = meet_record(w);
        check(int'(rec[47:36]) == masked, $sformatf(
              "record %0d shows %0d masked hits, expected %0d", w, rec[47:36], masked));
      end
      check(obs_cnt["STUCK_EVENTS"] == 5 && obs_cnt["MASKED"] == 4, $sformatf(
            "STUCK_EVENTS %0d MASKED %0d, expected 5 and 4", obs_cnt["STUCK_EVENTS"],
            obs_cnt["MASKED"]));
    endtask

    // ========================================================================
    // MASK_CFG AND RELEASE_STEPS WRITTEN AT A SEAL
    // ========================================================================
    // One probe channel on port 0 per window, hit in the steps of hit_steps. The register is set
    // to old_value, then written to new_value in the seal cycle of seal_step plus offset. The seal is
    // the timer's, or with hit_seal the acceptance of the probe's hit of the next step.
    task meet_mask_round(int channel, bit [15:0] addr, bit [31:0] old_value, bit [31:0] new_value,
                         int seal_step, int offset, bit hit_seal, int hit_steps, int masked,
                         bit masked_end, string what);
      int t0;
      int tag;
      int seal;
      int arrival = hit_seal ? MeetArrival : hit_latency + MeetArrival;
      int records = obs_rec.size();
      bit [31:0] base;
      bit [31:0] data;
      bit [63:0] rec;
      apb.set(addr, old_value);
      apb.get(counter_addr("MASKED"), base);
      next_window = vif.next_cycle + 16;
      tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        if (hit_steps >> s & 1) irq_hit(tag, channel, s, MeetAmp + s, t0 + s * period + arrival);
      end
      seal = hit_seal ? meet_hit_seal(t0, seal_step) : meet_seal(t0, seal_step);
      write_at(seal + offset, addr, new_value);

      wait_records(records + 1);
      wait_cycles(8);
      apb.get(counter_addr("MASKED"), data);
      check(data - base == masked, $sformatf("%s: MASKED rose by %0d, expected %0d", what,
                                             data - base, masked));
      apb.get(RegMaskStatus + 16'(4 * (channel / 32)), data);
      check(data[channel%32] == masked_end, $sformatf(
            "%s: channel %0d auto-masked %0d after the window, expected %0d", what, channel,
            data[channel%32], masked_end));
      rec = meet_record(records);
      check(int'(rec[47:36]) == masked, $sformatf("%s: record shows %0d masked hits, expected %0d",
                                                  what, rec[47:36], masked));
      if (hit_seal) begin
        int sealing = seal_step + 1;
        int accepted = settings_hit_cycle(stim_lines, hit_word(tag, channel, sealing,
                                                               MeetAmp + sealing));
        check(accepted == seal, $sformatf("%s: hit of step %0d accepted in cycle %0d, planned %0d",
                                          what, sealing, accepted, seal));
      end
      $display("MEET %s: write in %0d, seal %0d, %0d masked hits", what, seal + offset, seal,
               rec[47:36]);
    endtask

    // A probe hit in steps 0 to 5 has count 3 from the update of step 2 and 4 from that of step
    // 3. MASK_ON moves between 3 and 100, so the update that takes the new value decides which
    // hits of the window end MASKED. With MASK_OFF 10, a channel masked at step 2 is released
    // at the first update with RELEASE_STEPS 1, and masked again at the next one while it has
    // hits (steps 4 to 6).
    task test_mask_write_meets_seal();
      bring_up(MeetMaskLength);
      meet_mask_round(0, RegMaskCfg, MeetMaskLow, MeetMaskHigh, 2, 0, 0, MeetMaskSteps, 3, 1,
                      "MASK_ON 3 to 100 in Tseal(2)");
      meet_mask_round(1, RegMaskCfg, MeetMaskLow, MeetMaskHigh, 2, -1, 0, MeetMaskSteps, 0, 0,
                      "MASK_ON 3 to 100 in Tseal(2) - 1");
      meet_mask_round(2, RegMaskCfg, MeetMaskHigh, MeetMaskLow, 2, 0, 0, MeetMaskSteps, 2, 1,
                      "MASK_ON 100 to 3 in Tseal(2)");
      meet_mask_round(3, RegMaskCfg, MeetMaskHigh, MeetMaskLow, 2, -1, 0, MeetMaskSteps, 3, 1,
                      "MASK_ON 100 to 3 in Tseal(2) - 1");
      meet_mask_round(4, RegMaskCfg, MeetMaskLow, MeetMaskHigh, 2, 0, 1, MeetMaskSteps, 3, 1,
                      "MASK_ON 3 to 100 with the hit that seals step 2");
      meet_mask_round(5, RegMaskCfg, MeetMaskLow, MeetMaskHigh, 2, -1, 1, MeetMaskSteps, 0, 0,
                      "MASK_ON 3 to 100 one cycle before the hit that seals step 2");
      apb.set(RegMaskCfg, MeetReleaseCfg);
      meet_mask_round(6, RegReleaseSteps, MeetReleaseLong, MeetReleaseShort, 3, -1, 0,
                      MeetReleaseSteps, 1, 1, "RELEASE_STEPS 100 to 1 in Tseal(3) - 1");
      meet_mask_round(7, RegReleaseSteps, MeetReleaseLong, MeetReleaseShort, 3, 0, 0,
                      MeetReleaseSteps, 2, 0, "RELEASE_STEPS 100 to 1 in Tseal(3)");
      drain();
      read_counters();
      check(obs_cnt["MASKED"] == 14, $sformatf("MASKED %0d, expected 14", obs_cnt["MASKED"]));
    endtask

    // ========================================================================
    // START WITH THE TAG OF A LIVE WINDOW AT ITS SEAL
    // ========================================================================
    // Pins in Tseal - 2 and Tseal - 1 with the tag of the window sealed in Tseal: the start
    // decided in Tseal - 1 is refused and the one decided in Tseal opens a window. A hit of the
    // old window's last step in Tseal - 1 is binned, one stamped 0 in Tseal is judged against
    // the old window and rejected, and one in Tseal + 1 belongs to the new window, which shares
    // the old window's parameter entry.
    task meet_tag_edge(int tag, int seal, int old_step, int new_steps, string what);
      int last_port = num_ports - 1;
      bit [31:0] data;
      dig[0].push(seal - 1, hit_word(tag, MeetTagChannel, old_step, MeetAmp));
      dig[last_port].push(seal, hit_word(tag, last_port * ch_per_port + MeetTagChannel, 0,
                                         MeetAmp));
      dig[0].push(seal + 1, hit_word(tag, MeetTagChannel, 0, MeetAmp));
      timing.tag = tag;
      void'(start_window(seal - 2, 0, {what, ", start in Tseal - 1"}));
      timing.tag = tag;
      void'(start_window(seal - 1, new_steps, {what, ", start in Tseal"}, 0, 1));
      read_at(seal, RegIrqStatus, data);
      check(!data[IrqWinRefused], $sformatf("%s: WIN_REFUSED set before its set cycle", what));
      read_at(seal + 3, RegIrqStatus, data);
      check(data[IrqWinRefused], $sformatf("%s: WIN_REFUSED clear after the refused start", what));
      start_verdict(what);
    endtask

    // A has two steps at the reset front end. A2 runs HIT_LATENCY 1023 and B2 follows it at 96,
    // so the seal of B2's only step is raised to that of A2, 831 cycles after its own.
    task test_start_meets_tag_seal();
      int pin;
      int t0;
      int tag;
      int seal;
      bring_up(2);
      apb.set(RegIrqStatus, 32'hFFF);

      pin = start_pin();
      tag = start_window(pin, 2, "A", 0, 1);
      seal = pin + 1 + 2 * period + hit_latency;
      meet_tag_edge(tag, seal, 1, 2, "tag of A");

      wait_until(seal + 8);
      apb.set(RegIrqStatus, 32'hFFF);
      set_front_end(1, period, MeetLongLatency, MeetLongDelay);
      commit();
      pin = start_pin();
      void'(start_window(pin, 1, "A2 at HIT_LATENCY 1023", 0, 1));
      t0 = pin + 1;
      wait_until(t0 + 2);
      set_front_end(1, period, 96, MeetLongDelay);
      commit();
      check(vif.next_cycle + 2 < t0 + period - 1, "B2 set committed too late");
      tag = start_window(t0 + period - 1, 1, "B2 at HIT_LATENCY 96 behind A2", 0, 1);
      seal = t0 + period + MeetLongLatency;
      meet_tag_edge(tag, seal, 0, 1, "tag of B2 at the seal of A2");

      drain();
      read_counters();
      start_log_checks();
      start_record_checks();
      check(obs_cnt["BINNED"] == 4 && obs_cnt["REJ_TIMESTAMP"] == 2, $sformatf(
            "BINNED %0d REJ_TIMESTAMP %0d, expected 4 and 2", obs_cnt["BINNED"],
            obs_cnt["REJ_TIMESTAMP"]));
    endtask

    // ========================================================================
    // PINS IN THE LAST CYCLE BEFORE A RESET
    // ========================================================================
    // A window's record waits on TREADY and its trigger, due 600 cycles after its last step,
    // is pending when a one-cycle reset falls. window_start and eos are sampled in the cycle
    // before it. A start kept through the reset would act in init, where it is refused and
    // counted, or would take the window sequence number 0 and the tag before the first window
    // after init. That window gets the same tag and must be sequence number 0.
    task test_reset_meets_last_pins();
      int t0;
      int tag;
      int reset_at;
      int lost_tag;
      bit [31:0] value;
      bit [63:0] rec;
      bring_up(2);
      set_trig_latency(MeetTriggerLatency);
      commit();
      sink.hold_until = 1 << 30;
      shower.kind = ShowerNarrow;
      shower.centre = num_channels() / 2;
      shower.peak = 200;
      void'(window());
      t0 = last_t0();
      reset_at = t0 + 2 * period + MeetResetLead;

      lost_tag = timing.tag;
      void'(timing.window_start(reset_at - 1));
      timing.end_of_sequence(reset_at - 1);
      wait_until(reset_at - 40);
      apb.get(counter_addr("RECORDS"), value);
      check(value == 1, $sformatf("RECORDS %0d before the reset, expected 1", value));
      apb.get(counter_addr("TRIGGERS"), value);
      check(value == 0, $sformatf("TRIGGERS %0d before the reset, expected 0", value));
      wait_until(reset_at - 1);
      check(vif.m_axis_tvalid && obs_rec.size() == 0 && obs_trig.size() == 0, $sformatf(
            "before the reset TVALID %0d, %0d records and %0d triggers, expected a waiting record",
            vif.m_axis_tvalid, obs_rec.size(), obs_trig.size()));
      do_reset(1);
      sink.hold_until = 0;
      stim_end = 0;
      check(segments.size() == 1, $sformatf("%0d segments after the reset", segments.size()));
      if (segments.size() > 0) begin
        string ended[$] = segments[0].stim;
        check(meet_logged(ended, $sformatf("WS %0d ", reset_at - 1)) &&
              meet_logged(ended, $sformatf("EOS %0d ", reset_at - 1)) &&
              meet_logged(ended, $sformatf("END %0d ", reset_at - 1)), $sformatf(
              "window_start and eos not logged in cycle %0d, the last before the reset",
              reset_at - 1));
      end

      // Nothing of the lost start during init
      wait_until(8);
      read_at(10, counter_addr("WIN_REFUSED"), value);
      check(value == 0, $sformatf("WIN_REFUSED %0d after the reset", value));
      read_at(14, counter_addr("WIN_OPENED"), value);
      check(value == 0, $sformatf("WIN_OPENED %0d after the reset", value));
      read_at(18, RegIrqStatus, value);
      check(value == 0, $sformatf("IRQ_STATUS 0x%03h after the reset", value));
      read_at(22, RegStatus, value);
      check(!value[StatWindowOpen] && value[18:16] == 0, $sformatf(
            "STATUS 0x%08h after the reset", value));
      check(!vif.m_axis_tvalid, "TVALID high in init after the reset");

      wait_init();
      apb.set(RegWinLength, 2);
      length = 2;
      trig_latency = 0;
      commit();
      run_engine();
      next_window = vif.next_cycle + 32;
      timing.tag = lost_tag;
      tag = open_window(t0);
      check(tag == lost_tag, "first window after the reset does not carry the lost tag");
      drain();
      read_counters();
      check(obs_rec.size() == 1 && obs_trig.size() == 1, $sformatf(
            "%0d records and %0d triggers after the reset, expected one each", obs_rec.size(),
            obs_trig.size()));
      rec = meet_record(0);
      check(rec[55:48] == 0 && rec[23:16] == 1 && rec[56], $sformatf(
            "record after the reset has window %0d, step %0d, decided %0d, expected 0, 1, 1",
            rec[55:48], rec[23:16], rec[56]));
      if (obs_trig.size() > 0)
        check(obs_trig[0] > t0 + 2 * period, $sformatf(
              "trigger in cycle %0d after the reset, before the end of the new window",
              obs_trig[0]));
      check(obs_cnt["WIN_OPENED"] == 1 && obs_cnt["WIN_REFUSED"] == 0, $sformatf(
            "WIN_OPENED %0d WIN_REFUSED %0d after the reset, expected 1 and 0",
            obs_cnt["WIN_OPENED"], obs_cnt["WIN_REFUSED"]));
    endtask

    function bit meet_logged(ref string lines[$], input string prefix);
      foreach (lines[i]) begin
        string line = {lines[i], " "};
        if (line.len() >= prefix.len() && line.substr(0, prefix.len() - 1) == prefix) return 1;
      end
      return 0;
    endfunction
