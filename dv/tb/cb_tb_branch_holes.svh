    // ========================================================================
    // MASK AGE PAST ITS RANGE
    // ========================================================================
    localparam int AgePeriod = 72;
    localparam int AgeLatency = 96;
    localparam int AgeWindows = 257;
    localparam int AgeHitEvery = 16;
    localparam int AgeLastHit = 65584;  // the count falls to zero with the update of step 65648
    localparam int AgeRelease = AgeLastHit + HistSteps;
    localparam int AgeLateHit = 65660;

    function bit age_hit_step(int gsn);
      return (gsn <= AgeLastHit && gsn % AgeHitEvery == 0) || gsn == AgeLateHit;
    endfunction

    // Read of MASK_STATUS between the seal update of step g and that of step g + 1. No hit
    // of step g + 2 is sent there, so the update of g + 1 waits for its timer seal.
    task age_expect_mask(int channel, int first_t0, int gsn, bit masked, string what);
      bit [31:0] data;
      read_at(first_t0 + (gsn + 1) * AgePeriod + AgeLatency + 40,
              RegMaskStatus + 16'(4 * (channel / 32)), data);
      check(data[channel%32] == masked, $sformatf(
            "channel %0d auto-masked %0d after the update of step %0d, expected %0d (%s)",
            channel, data[channel%32], gsn, masked, what));
    endtask

    // Small size only. One channel is masked by the update of step 0 and keeps a count of 1
    // to 4 through step 65647, so it stays masked for more than 65,536 updates under
    // RELEASE_STEPS 65535. Once the count is 0 the channel must be released at once, because
    // g - g_mask is then above RELEASE_STEPS, and the hit of step 65660 must pass unmasked.
    task test_mask_age_saturation();
      int channel = num_channels() - 3;
      int port = channel / ch_per_port;
      int gsn = 0;
      int first_t0;
      bit [31:0] masked;
      short_period_bring_up(256, AgePeriod, AgeLatency, release_minimum(AgeLatency));
      apb.set(RegMaskCfg, 1);
      apb.set(RegReleaseSteps, 65535);

      for (int w = 0; w < AgeWindows && !apb.aborted; w++) begin
        int t0;
        int tag;
        if (w > 0) wait_until(win_t0[w-1] + (length - 4) * period);
        tag = open_window(t0);
        if (w == 0) first_t0 = t0;
        check(t0 == first_t0 + gsn * period, $sformatf("window %0d starts in cycle %0d", w, t0));
        for (int s = 0; s < length; s++) begin
          if (age_hit_step(gsn + s)) begin
            dig[port].push(t0 + s * period + 8, hit_word(tag, channel, s, 100));
          end
        end

        // The age passes 65535 in the first step of the last window
        if (w == AgeWindows - 1) begin
          age_expect_mask(channel, first_t0, 65536, 1, "count above MASK_OFF");
          age_expect_mask(channel, first_t0, AgeRelease - 1, 1, "count still 1");
          age_expect_mask(channel, first_t0, AgeRelease, 0, "count 0");
          age_expect_mask(channel, first_t0, AgeLateHit, 1, "masked again by the late hit");
        end
        gsn += length;
      end

      wait_until(first_t0 + gsn * period + AgeLatency + 200);
      apb.get(counter_addr("MASKED"), masked);
      check(masked == AgeLastHit / AgeHitEvery, $sformatf("MASKED %0d, expected %0d", masked,
                                                          AgeLastHit / AgeHitEvery));
      expect_nonzero = '{"MASKED", "BINNED"};
    endtask
