    // ========================================================================
    // TRIGGER AND APB WRITE AT THE FIRST CYCLE OF A RESET
    // ========================================================================
    localparam int EdgeLength = 2;
    localparam int EdgeTriggerLatency = 600;  // due well after the record push
    localparam bit [31:0] EdgeIrqEnable = 'h7FF;
    localparam bit [31:0] EdgeTrigLatency = 100;

    // One shower window. The issue cycle comes from its record, which must show a trigger that
    // is not late, so the trigger issues exactly at its due cycle.
    task edge_trigger_window(output int issue);
      bit [63:0] record;
      int t0;
      int records = obs_rec.size();
      int deadline;
      issue = -1;
      void'(window());
      t0 = last_t0();
      deadline = t0 + length * period + EdgeTriggerLatency;
      while (obs_rec.size() == records && vif.next_cycle < deadline) @(negedge vif.clk);
      check(obs_rec.size() > records, $sformatf("no record of the window of cycle %0d", t0));
      if (obs_rec.size() == records) return;
      void'($sscanf(obs_rec[records], "%h", record));
      check(record[58] && !record[59], $sformatf(
            "record %016h: trigger issued %0d, late %0d, expected 1 and 0", record, record[58],
            record[59]));
      if (!record[58] || record[59]) return;
      issue = t0 + (int'(record[23:16]) + 1) * period + trig_latency;
      check(vif.next_cycle < issue - 2, $sformatf(
            "record of the window of cycle %0d arrives after its trigger is due in %0d", t0,
            issue));
    endtask

    // A write set up in reset_at - 1 whose access cycle is the first cycle of the reset, so it
    // meets rst_n low in the cycle that would complete it. The reset lasts cycles cycles.
    task edge_write_into_reset(int reset_at, int cycles, bit [15:0] addr, bit [31:0] data);
      check(vif.next_cycle < reset_at - 1, $sformatf(
            "write into the reset of cycle %0d scheduled too late", reset_at));
      apb.lock.get(1);
      wait_until(reset_at - 1);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b1;
      vif.paddr = addr;
      vif.pwdata = data;
      vif.pstrb = 4'hF;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      vif.rst_n = 1'b0;
      apb.lock.put(1);
      do_reset(cycles - 1);
      stim_end = 0;
    endtask

    function string edge_cycles(int cycles[$]);
      string text = "";
      foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
      return text == "" ? " none" : text;
    endfunction

    // Two windows at TRIG_LATENCY 600, each followed by a reset planned from its record. The
    // first reset starts in the issue cycle I of the trigger and lasts one cycle, so the trigger
    // must pulse in it. The second starts in I - 1 and lasts three cycles, so the trigger is
    // lost. Each reset meets a write in its access cycle (IRQ_ENABLE, then the TRIG_LATENCY
    // shadow), and after init the register must hold its reset value and STATUS must still show
    // the commit that reset leaves pending. A last window is compared in full.
    task test_reset_meets_trigger_and_write();
      int issue;
      bring_up(EdgeLength);
      set_trig_latency(EdgeTriggerLatency);
      commit();
      shower.kind = ShowerNarrow;
      shower.centre = num_channels() / 2;
      shower.peak = 200;

      // Trigger in the first reset cycle
      edge_trigger_window(issue);
      if (issue < 0) return;
      edge_write_into_reset(issue, 1, RegIrqEnable, EdgeIrqEnable);
      check(segments.size() == 1 && segments[0].trig.size() == 1 &&
            segments[0].trig[0] == issue, $sformatf(
            "triggers before the reset of cycle %0d:%s, expected %0d", issue,
            edge_cycles(segments[segments.size()-1].trig), issue));
      $display("EDGE reset in the issue cycle %0d, triggers seen:%s", issue,
               edge_cycles(segments[segments.size()-1].trig));
      wait_init();
      apb.read_expect(RegIrqEnable, 0, .what("after a write that met the reset"));
      apb.read_expect(RegStatus, 32'h0000_0011, .what("after a write that met the reset"));
      check(!vif.irq, "irq high after a write of IRQ_ENABLE that met the reset");

      // Trigger one cycle into the reset
      bring_up(EdgeLength);
      set_trig_latency(EdgeTriggerLatency);
      commit();
      edge_trigger_window(issue);
      if (issue < 0) return;
      edge_write_into_reset(issue - 1, 3, RegTrigLatency, EdgeTrigLatency);
      check(segments.size() == 2 && segments[1].trig.size() == 0, $sformatf(
            "triggers before the reset of cycle %0d:%s, expected none", issue - 1,
            edge_cycles(segments[segments.size()-1].trig)));
      $display("EDGE reset in %0d, the cycle before the issue cycle, triggers seen:%s",
               issue - 1, edge_cycles(segments[segments.size()-1].trig));
      wait_init();
      apb.read_expect(RegTrigLatency, 0, .what("after a write that met the reset"));
      apb.read_expect(RegStatus, 32'h0000_0011, .what("after a write that met the reset"));

      // A window after both resets
      bring_up(EdgeLength);
      trig_latency = 0;
      void'(window());
      expect_nonzero = '{"BINNED", "TRIGGERS"};
    endtask
