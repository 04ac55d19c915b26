    // ========================================================================
    // REGISTER MAP WALK
    // ========================================================================
    typedef enum int {
      RmReadOnly,
      RmReadWrite,
      RmShadow,
      RmWriteOnly,
      RmClear
    } rm_access_e;

    typedef struct {
      bit [15:0] addr;
      rm_access_e access;
      bit [31:0] fields;
      bit [31:0] reset;
      int low;  // range of a numeric shadow on the whole word, none when low > high
      int high;
    } rm_reg_t;

    localparam int RmInitCycles = 128;
    localparam bit [15:0] RmId = 16'h000;
    localparam bit [15:0] RmCtrl = 16'h004;
    localparam bit [15:0] RmStatus = 16'h008;
    localparam bit [15:0] RmCommit = 16'h00C;
    localparam bit [15:0] RmStepPeriod = 16'h014;
    localparam bit [15:0] RmWinLength = 16'h010;
    localparam bit [15:0] RmTrigLatency = 16'h044;
    localparam bit [15:0] RmShedInputs = 16'h048;
    localparam bit [15:0] RmShedSpikes1 = 16'h04C;
    localparam bit [15:0] RmShedSpikes2 = 16'h050;
    localparam bit [15:0] RmMaskCfg = 16'h060;
    localparam bit [15:0] RmStepBudget = 16'h068;
    localparam bit [15:0] RmIrqStatus = 16'h080;
    localparam bit [15:0] RmIrqEnable = 16'h084;
    localparam bit [15:0] RmCounterBase = 16'h100;
    localparam bit [15:0] RmMaskStatus = 16'h200;
    localparam bit [15:0] RmStuckStatus = 16'h220;
    localparam bit [15:0] RmTblIndex = 16'h300;
    localparam bit [15:0] RmTblData = 16'h304;
    localparam bit [15:0] RmTblCmd = 16'h314;
    localparam int RmPeriod = 96;
    localparam int RmLatency = 96;
    localparam int RmDelay = 384;
    localparam int RmScrubRows = 16;  // rows of every core loaded before SCRUB_EN is walked
    localparam int RmAmp = 100;
    localparam int RmIrqOverrun = 7;
    localparam int RmIrqWinRefused = 5;
    localparam int RmIrqTrigLate = 3;
    localparam int RmIrqStuck = 9;
    localparam int RmIrqRecord = 10;
    localparam int RmIrqRecDrop = 2;
    localparam int RmIrqReleaseMiss = 6;

    string rm_counter_names[29] = '{
        "ACCEPTED", "REJ_PARITY", "REJ_RANGE", "REJ_TIMESTAMP", "REJ_DUPLICATE", "REJ_THRESHOLD",
        "MASKED", "BINNED", "SHED", "WIN_OPENED", "WIN_REFUSED", "RELEASE_MISS", "STEPS",
        "SHED_STEPS", "SPIKES_DROPPED", "STEP_OVERRUN", "STEP_MAX", "RECORDS", "RECORDS_DROPPED",
        "TRIGGERS", "TRIG_LATE", "TRIG_DROPPED", "SEC_CORRECTED", "DED", "PARITY_ERRORS",
        "SCRUB_CORRECTED", "SCRUB_DED", "POOL_STALL", "STUCK_EVENTS"
    };

    rm_reg_t rm_map[$];
    string rm_name[int];  // by address
    bit [31:0] rm_value[int];  // expected contents by address
    bit [31:0] rm_known[int];  // bits of rm_value that are defined
    bit rm_pending;
    int rm_pq_used;
    int rm_entry_period[$];
    int rm_entry_cost[$];
    bit rm_init_done;
    bit rm_busy;  // a window is open or its record is still to come

    // Table rows written so far, by table * 4096 + index
    bit [31:0] rm_row[int][4];
    bit [31:0] rm_row_known[int][4];

    // Driver state
    int rm_gap;  // idle cycles ahead of each access
    int rm_prot = -1;  // PPROT of every access, random when negative
    int rm_setup;
    int rm_done;
    int rm_waits;
    int rm_accesses;
    int rm_checks;
    int rm_failed;
    int rm_scrub_rows;
    int rm_tag;

    // Labels reach the tasks through rm_what instead of an argument. A string built inside the
    // argument list of a task call corrupted the heap of the simulator (GCC 12 coroutines).
    string rm_what;

    // ========================================================================
    // MAP
    // ========================================================================
    function void rm_add(bit [15:0] addr, string name, rm_access_e access, bit [31:0] fields,
                         bit [31:0] reset, int low = 1, int high = 0);
      rm_reg_t r;
      r.addr = addr;
      rm_name[addr] = name;
      r.access = access;
      r.fields = fields;
      r.reset = reset;
      r.low = low;
      r.high = high;
      rm_map.push_back(r);
    endfunction

    function bit [31:0] rm_channel_bits(int word);
      int first = 32 * word;
      int count = num_channels() - first;
      if (count >= 32) return 32'hFFFF_FFFF;
      if (count <= 0) return 32'h0;
      return (32'h1 << count) - 1;
    endfunction

    function void rm_build_map();
      rm_map.delete();
      rm_add(RmId, "ID", RmReadOnly, 32'hFFFF_FFFF, 32'hCB5E_0100);
      rm_add(RmCtrl, "CTRL", RmReadWrite, 32'h3, 32'h1);
      rm_add(RmStatus, "STATUS", RmReadOnly, 32'h0007_3F1F, 32'h11);
      rm_add(RmCommit, "COMMIT", RmWriteOnly, 32'h1, 32'h0);
      rm_add(16'h010, "WIN_LENGTH", RmShadow, 32'h1FF, 256, 1, 256);
      rm_add(16'h014, "STEP_PERIOD", RmShadow, 32'h3FF, 96, 72, 1023);
      rm_add(16'h018, "HIT_LATENCY", RmShadow, 32'h3FF, 96, 0, 1023);
      rm_add(16'h01C, "RELEASE_DELAY", RmShadow, 32'hFFF, 384, 0, 4095);
      rm_add(16'h020, "L1_CFG", RmShadow, 32'hFFF, 32'hC0);
      rm_add(16'h024, "L1_THR", RmShadow, 32'h7FFF, 1024, 1, 32767);
      rm_add(16'h028, "L2_CFG", RmShadow, 32'h1FFF, 32'hC0);
      rm_add(16'h02C, "L2_THR", RmShadow, 32'h7FFF, 1024, 1, 32767);
      rm_add(16'h030, "RO_CFG", RmShadow, 32'h7FFF, 32'hC0);
      rm_add(16'h034, "RO_THR", RmShadow, 32'h7FFF, 1024, 1, 32767);
      rm_add(16'h038, "CLASS_THR", RmShadow, 32'hFFFF, 32'h1000);
      rm_add(16'h03C, "TRIG_CLASS_MASK", RmShadow, 32'hFFFF, 32'hFFFF);
      rm_add(16'h040, "TRIG_LOGIT_THR", RmShadow, 32'hFFFF, 32'h0);
      rm_add(16'h044, "TRIG_LATENCY", RmShadow, 32'h3FF, 0, 0, 1023);
      rm_add(16'h048, "SHED_INPUTS", RmShadow, 32'h1FF, 40);
      rm_add(16'h04C, "SHED_SPIKES1", RmShadow, 32'hFF, 16);
      rm_add(16'h050, "SHED_SPIKES2", RmShadow, 32'h7F, 8);
      rm_add(16'h060, "MASK_CFG", RmReadWrite, 32'h00FF_7F7F, 32'h0020_0830);
      rm_add(16'h064, "RELEASE_STEPS", RmReadWrite, 32'hFFFF, 128);
      rm_add(16'h068, "STEP_BUDGET", RmReadWrite, 32'hFFFF, 96);
      rm_add(RmIrqStatus, "IRQ_STATUS", RmClear, 32'hFFF, 0);
      rm_add(RmIrqEnable, "IRQ_ENABLE", RmReadWrite, 32'hFFF, 0);
      foreach (rm_counter_names[i])
        rm_add(RmCounterBase + 16'(4 * i), rm_counter_names[i], RmReadOnly, 32'hFFFF_FFFF, 0);
      for (int k = 0; k < 8; k++) begin
        rm_add(RmMaskStatus + 16'(4 * k), $sformatf("MASK_STATUS%0d", k), RmReadOnly,
               rm_channel_bits(k), 0);
      end
      for (int k = 0; k < 8; k++) begin
        rm_add(RmStuckStatus + 16'(4 * k), $sformatf("STUCK_STATUS%0d", k), RmClear,
               rm_channel_bits(k), 0);
      end
      rm_add(RmTblIndex, "TBL_INDEX", RmReadWrite, 32'h0003_0FFF, 0);
      for (int k = 0; k < 4; k++) begin
        rm_add(RmTblData + 16'(4 * k), $sformatf("TBL_DATA%0d", k), RmReadWrite, 32'hFFFF_FFFF, 0);
      end
      rm_add(RmTblCmd, "TBL_CMD", RmWriteOnly, 32'h3, 0);
    endfunction

    function int rm_find(bit [15:0] addr);
      foreach (rm_map[i]) if (rm_map[i].addr == addr) return i;
      return -1;
    endfunction

    function bit rm_is_counter(bit [15:0] addr);
      return addr >= RmCounterBase && addr < RmCounterBase + 16'(4 * 29);
    endfunction

    // Expected state after a reset
    function void rm_reset_state();
      foreach (rm_map[i]) begin
        rm_value[rm_map[i].addr] = (rm_map[i].access == RmWriteOnly) ? 0 : rm_map[i].reset;
        rm_known[rm_map[i].addr] = 32'hFFFF_FFFF;
      end
      rm_pending = 1;
      rm_pq_used = 0;
      rm_entry_period.delete();
      rm_entry_cost.delete();
      rm_row.delete();
      rm_row_known.delete();
      rm_init_done = 0;
    endfunction

    // ========================================================================
    // CHECKS
    // ========================================================================
    // Every failure is printed, beyond the testbench's own limit
    function void rm_check(bit cond, string msg);
      rm_checks++;
      if (cond) return;
      rm_failed++;
      tb_errors++;
      $display("ERROR: %s", msg);
    endfunction

    // ========================================================================
    // APB DRIVER
    // ========================================================================
    // Returns at the falling edge after the completing edge with PSEL low, so an access that
    // follows at once is back to back. Negative waits take the table value of a plain access,
    // and -2 leaves the wait states unchecked.
    task rm_xfer(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb, int waits,
                 output bit [31:0] rdata, output bit err);
      int limit = 64;
      repeat (rm_gap) @(negedge vif.clk);
      rm_setup = vif.next_cycle;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? data : $urandom();
      vif.pstrb = strb;
      vif.pprot = rm_prot < 0 ? 3'($urandom()) : 3'(rm_prot);
      @(negedge vif.clk);
      vif.penable = 1'b1;
      do begin
        @(negedge vif.clk);
        limit--;
      end while (!vif.apb_done && limit > 0);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      rdata = vif.apb_rdata;
      err = vif.apb_err;
      rm_done = vif.cycle_now;
      rm_waits = rm_done - rm_setup - 1;
      rm_accesses++;
      if (!vif.apb_done) begin
        tb_error($sformatf("APB %s of 0x%04h got no PREADY", write ? "write" : "read", addr));
        apb.aborted = 1;
        err = 1;
        return;
      end
      if (waits == -1) waits = write ? 0 : 1;
      if (waits != -2) begin
        rm_check(rm_waits == waits, $sformatf(
                 "[Registers] %s of 0x%04h set up in cycle %0d: %0d wait states, expected %0d",
                 write ? "write" : "read", addr, rm_setup, rm_waits, waits));
      end
    endtask

    task rm_write(bit [15:0] addr, bit [31:0] data, bit refused,
                  bit [3:0] strb = 4'hF, int waits = -1);
      string what = rm_what;
      bit [31:0] rdata;
      bit err;
      rm_xfer(1, addr, data, strb, waits, rdata, err);
      rm_check(err == refused, $sformatf(
               "[Registers] %s: write 0x%04h <- 0x%08h PSTRB 0x%h in cycle %0d, PSLVERR %0d, expected %0d",
               what, addr, data, strb, rm_done, err, refused));
    endtask

    task rm_read(bit [15:0] addr, output bit [31:0] data, input bit refused,
                 bit [3:0] strb = 4'h0);
      string what = rm_what;
      bit err;
      rm_xfer(0, addr, 32'h0, strb, -1, data, err);
      rm_check(err == refused, $sformatf(
               "[Registers] %s: read 0x%04h in cycle %0d, PSLVERR %0d, expected %0d", what, addr,
               rm_done, err, refused));
    endtask

    task rm_expect(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask,
                   bit [3:0] strb = 4'h0);
      string what = rm_what;
      bit [31:0] data;
      rm_read(addr, data, 0, strb);
      rm_check((data & mask) == (expected & mask), $sformatf(
               "[Registers] %s: 0x%04h read 0x%08h in cycle %0d, expected 0x%08h (mask 0x%08h)",
               what, addr, data, rm_done, expected, mask));
    endtask

    task rm_expect_reg(bit [15:0] addr);
      rm_expect(addr, rm_value[addr], rm_known[addr]);
    endtask

    function bit [31:0] rm_status_value();
      bit paused = rm_value[RmCtrl][0] && rm_init_done;
      return 32'(paused) | 32'(!rm_init_done) << 3 | 32'(rm_pending) << 4 | 32'(rm_pq_used) << 16;
    endfunction

    // Only while no window is open and every record is out
    task rm_expect_status();
      string what = rm_what;
      rm_what = {what, ", STATUS"};
      rm_expect(RmStatus, rm_status_value(), 32'hFFFF_FFFF);
    endtask

    function void rm_expect_irq_pin(string what);
      bit expected = |(rm_value[RmIrqStatus] & rm_value[RmIrqEnable]);
      rm_check(vif.irq == expected, $sformatf(
               "[Interrupt status] %s: irq %0d in cycle %0d, expected %0d (status 0x%03h, enable 0x%03h)",
               what, vif.irq, vif.next_cycle, expected, rm_value[RmIrqStatus],
               rm_value[RmIrqEnable]));
    endfunction

    task rm_at(int cycle);
      rm_check(vif.next_cycle <= cycle, $sformatf(
               "access for cycle %0d scheduled too late, at %0d", cycle, vif.next_cycle));
      while (vif.next_cycle < cycle) @(negedge vif.clk);
    endtask

    // Every mapped register against the expected state, counters against a snapshot
    task rm_check_all();
      string what = rm_what;
      foreach (rm_map[i]) begin
        if (rm_map[i].addr == RmStatus) begin
          rm_what = what;
          rm_expect_status();
        end else begin
          rm_what = {what, ", ", rm_name[rm_map[i].addr]};
          rm_expect_reg(rm_map[i].addr);
        end
      end
    endtask

    task rm_snapshot(bit [15:0] first, int words);
      for (int k = 0; k < words; k++) begin
        bit [31:0] data;
        rm_what = "snapshot";
        rm_read(first + 16'(4 * k), data, 0);
        rm_value[first+16'(4*k)] = data;
        rm_known[first+16'(4*k)] = 32'hFFFF_FFFF;
      end
    endtask

    // ========================================================================
    // RESET
    // ========================================================================
    // Kind 1 and 2 set up a read or a write in the last reset cycle. Its first access cycle is
    // cycle 0, so it completes in the cycle given by its wait states.
    task rm_reset(int kind, bit [15:0] addr = 0, bit [31:0] data = 0, int waits = 0);
      bit [31:0] rdata;
      int limit = 16;
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      for (int p = 0; p < num_ports; p++) dig[p].flush();
      timing.flush();
      repeat (7) @(negedge vif.clk);
      if (kind != 0) begin
        vif.psel = 1'b1;
        vif.pwrite = kind == 2;
        vif.paddr = addr;
        vif.pwdata = data;
        vif.pstrb = kind == 2 ? 4'hF : 4'h0;
        vif.pprot = 3'($urandom());
      end
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      apb.immediate = 1;
      apb.staging_known = 0;
      rm_reset_state();
      if (kind == 0) return;
      vif.penable = 1'b1;
      do begin
        @(negedge vif.clk);
        limit--;
      end while (!vif.apb_done && limit > 0);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      rdata = vif.apb_rdata;
      rm_check(vif.apb_done && vif.cycle_now == waits, $sformatf(
               "[Registers] %s of 0x%04h set up in reset: completed in cycle %0d, expected %0d",
               kind == 2 ? "write" : "read", addr, vif.apb_done ? vif.cycle_now : -1, waits));
      rm_check(!vif.apb_err, "[Registers] access set up in reset ended in PSLVERR");
      if (kind == 1) begin
        rm_check(rdata == rm_value[addr], $sformatf(
                 "[Registers] read of 0x%04h set up in reset returned 0x%08h, expected 0x%08h",
                 addr, rdata, rm_value[addr]));
      end else begin
        rm_value[addr] = data & rm_map[rm_find(addr)].fields;
      end
    endtask

    // ========================================================================
    // SHADOWS AND COMMIT
    // ========================================================================
    function int rm_cost();
      return 18 + int'(rm_value[RmShedInputs]) + int'(rm_value[RmShedSpikes1]) +
          int'(rm_value[RmShedSpikes2]);
    endfunction

    function bit rm_commit_ok();
      int cost = rm_cost();
      int period = int'(rm_value[RmStepPeriod]);
      if (cost >= period) return 0;
      foreach (rm_entry_period[i]) begin
        if (cost >= rm_entry_period[i] || rm_entry_cost[i] >= period) return 0;
      end
      return 1;
    endfunction

    task rm_commit(bit [31:0] data, bit check_status = 1);
      string what = rm_what;
      bit refused = data[0] && !rm_commit_ok();
      rm_what = $sformatf("[Parameters, commit and pause] COMMIT %s (cost %0d, period %0d)", what,
                          rm_cost(), rm_value[RmStepPeriod]);
      rm_write(RmCommit, data, refused);
      if (data[0] && !refused) rm_pending = 1;
      if (check_status) begin
        rm_what = {"COMMIT ", what};
        rm_expect_status();
      end
    endtask

    // One write of a register and its read back, with the side effects on STATUS and irq
    task rm_try(int index, bit [31:0] data);
      string what = rm_what;
      rm_reg_t r = rm_map[index];
      bit [31:0] field = data & r.fields;
      bit refused = r.low <= r.high && (longint'(data) < r.low || longint'(data) > r.high);
      string label = $sformatf("%s %s 0x%08h", rm_name[r.addr], what, data);
      if (r.access == RmShadow) begin
        rm_what = {"ahead of ", label};
        rm_commit(1, 0);
      end
      rm_what = label;
      rm_write(r.addr, data, refused);
      if (!refused) begin
        if (r.access == RmClear) rm_value[r.addr] &= ~field;
        else rm_value[r.addr] = field;
        rm_known[r.addr] = 32'hFFFF_FFFF;
        if (r.access == RmShadow) rm_pending = 0;
      end
      if (r.addr == RmIrqStatus || r.addr == RmIrqEnable) rm_expect_irq_pin(label);
      rm_what = label;
      rm_expect_reg(r.addr);
      if (r.access == RmShadow || r.addr == RmCtrl) begin
        rm_what = label;
        rm_expect_status();
      end
    endtask

    function void rm_patterns(bit [31:0] fields, ref bit [31:0] values[$]);
      values.delete();
      for (int b = 0; b < 32; b++) if (fields[b]) values.push_back(32'h1 << b);
      for (int b = 0; b < 32; b++) if (fields[b]) values.push_back(fields & ~(32'h1 << b));
      values.push_back(fields);
      values.push_back(32'h0);
    endfunction

    // Walking ones and zeros, range edges, bits outside the field, then the reset value
    task rm_walk(int index);
      rm_reg_t r = rm_map[index];
      bit [31:0] values[$];
      rm_patterns(r.fields, values);
      if (r.low <= r.high) begin
        if (r.low > 0) values.push_back(32'(r.low - 1));
        values.push_back(32'(r.low));
        values.push_back(32'(r.high));
        values.push_back(32'(r.high + 1));

        // A numeric shadow refuses every bit above its field, also where the field is in range
        for (int b = 0; b < 32; b++) if (!r.fields[b]) values.push_back(r.reset | 32'h1 << b);
        values.push_back(-r.reset);
        values.push_back(32'hFFFF_FFFF);
      end
      foreach (values[i]) begin
        rm_what = "walk";
        rm_try(index, values[i]);
      end
      rm_what = "outside the field";
      rm_try(index, r.reset | ~r.fields);
      rm_what = "outside the field";
      rm_try(index, (r.fields & 32'h5555_5555 & ~32'h1) | ~r.fields | 32'(r.low > 0 ? r.low : 0));
      rm_what = "reset value";
      rm_try(index, r.reset);
    endtask

    // ========================================================================
    // TABLES
    // ========================================================================
    function int rm_inputs();
      return num_channels();
    endfunction

    function int rm_layer_size(int layer);
      int l1 = num_cores * core_lanes;
      case (layer)
        0: return l1;
        1: return l1 / 2;
        2: return core_lanes;
        default: return 0;
      endcase
    endfunction

    function int rm_core_rows(int core);
      int l1 = num_cores * core_lanes;
      if (core >= num_cores) return 0;
      if (core < num_cores / 2) return rm_inputs() + l1 + l1 / 2;
      if (core == num_cores / 2) return rm_inputs() + l1 / 2;
      return rm_inputs();
    endfunction

    function bit rm_index_ok(int table_sel, int index);
      case (table_sel)
        0: return index < num_channels();
        1: return (index % 512) < rm_core_rows(index / 512);
        2: return (index % 256) < rm_layer_size(index / 256);
        default: return 0;
      endcase
    endfunction

    function bit [31:0] rm_row_mask(int table_sel, int word);
      case (table_sel)
        0: return word == 0 ? 32'h03FF_FFFF : 32'h0;
        1: begin
          int lanes = core_lanes - 4 * word;
          if (lanes >= 4) return 32'hFFFF_FFFF;
          if (lanes <= 0) return 32'h0;
          return (32'h1 << (8 * lanes)) - 1;
        end
        default: return word == 0 ? 32'h00FF_7FFF : 32'h0;
      endcase
    endfunction

    function int rm_mapped_on(int input_idx, int except);
      int count = 0;
      foreach (rm_row[key]) begin
        if (key / 4096 == 0 && key % 4096 != except && rm_row[key][0][24] &&
            int'(rm_row[key][0][23:16]) == input_idx)
          count++;
      end
      return count;
    endfunction

    // TBL_CMD with the outcome the tables give for the current index and staging words
    task rm_table_cmd(bit [31:0] command, bit [3:0] strb = 4'hF);
      string what = rm_what;
      int table_sel = int'(rm_value[RmTblIndex][17:16]);
      int index = int'(rm_value[RmTblIndex][11:0]);
      int key = table_sel * 4096 + index;
      bit paused = rm_value[RmCtrl][0] && rm_init_done && !rm_busy;
      bit refused = 0;
      int waits = 0;
      string label = $sformatf("[Tables] TBL_CMD %0d, table %0d index %0d, %s", command,
                               table_sel, index, what);
      if (strb != 4'hF || !(command == 1 || command == 2) || !paused ||
          !rm_index_ok(table_sel, index)) begin
        refused = 1;
      end else if (command == 1 && table_sel == 0 && rm_value[RmTblData][24]) begin
        int target = int'(rm_value[RmTblData][23:16]);
        if (target >= rm_inputs()) begin
          refused = 1;
          waits = -2;  // no wait state count is given for a missing input
        end else if (rm_mapped_on(target, index) >= 4) begin
          refused = 1;
          waits = 1;
        end
      end
      if (!refused) begin
        if (table_sel == 2 || (command == 1 && table_sel == 0)) waits = 3;
        else if (command == 2 && table_sel == 1) waits = 4;
        else waits = 2;
      end
      rm_what = label;
      rm_write(RmTblCmd, command, refused, strb, waits);
      if (refused) return;
      for (int k = 0; k < 4; k++) begin
        bit [31:0] mask = rm_row_mask(table_sel, k);
        if (command == 1) begin
          rm_row[key][k] = rm_value[RmTblData+16'(4*k)] & mask;
          rm_row_known[key][k] = mask;
        end else if (rm_row.exists(key)) begin
          rm_value[RmTblData+16'(4*k)] = rm_row[key][k];
          rm_known[RmTblData+16'(4*k)] = rm_row_known[key][k];
        end else begin
          // Only the mapped and enable bits of a channel row are reset
          rm_value[RmTblData+16'(4*k)] = 0;
          rm_known[RmTblData+16'(4*k)] = (table_sel == 0 && k == 0) ? 32'h0300_0000 : 32'h0;
        end
      end
    endtask

    task rm_set(bit [15:0] addr, bit [31:0] data);
      int index = rm_find(addr);
      rm_write(addr, data, 0);
      rm_value[addr] = data & rm_map[index].fields;
      rm_known[addr] = 32'hFFFF_FFFF;
      if (rm_map[index].access == RmShadow) rm_pending = 0;
    endtask

    task rm_select(int table_sel, int index);
      rm_what = "table select";
      rm_set(RmTblIndex, 32'(table_sel) << 16 | 32'(index));
    endtask

    task rm_stage(bit [31:0] words[4], int count);
      for (int k = 0; k < count; k++) begin
        if (rm_value[RmTblData+16'(4*k)] != words[k] || rm_known[RmTblData+16'(4*k)] != '1) begin
          rm_what = "staging";
          rm_set(RmTblData + 16'(4 * k), words[k]);
        end
      end
    endtask

    task rm_staging_unchanged();
      string what = rm_what;
      rm_what = {what, ", TBL_INDEX"};
      rm_expect_reg(RmTblIndex);
      for (int k = 0; k < 4; k++) begin
        rm_what = {what, ", TBL_DATA"};
        rm_expect_reg(RmTblData + 16'(4 * k));
      end
    endtask

    task rm_row_write(int table_sel, int index, bit [31:0] words[4]);
      string what = rm_what;
      rm_select(table_sel, index);
      rm_stage(words, table_sel == 1 ? 4 : 1);
      rm_what = what;
      rm_table_cmd(1);
    endtask

    // Reads the row into the staging words and compares it with the rows written
    task rm_row_check(int table_sel, int index);
      string what = rm_what;
      bit [31:0] scratch[4] = '{32'hA5A5_5A5A, 32'h5A5A_A5A5, 32'h0F0F_F0F0, 32'hF0F0_0F0F};
      rm_select(table_sel, index);
      rm_stage(scratch, 4);
      rm_what = what;
      rm_table_cmd(2);
      for (int k = 0; k < 4; k++) begin
        rm_what = {what, ", row read"};
        rm_expect_reg(RmTblData + 16'(4 * k));
      end
    endtask

    // ========================================================================
    // WINDOWS
    // ========================================================================
    function void rm_channels(int kind, ref int channels[$]);
      channels.delete();
      for (int p = 0; p < num_ports; p++) begin
        int base = p * ch_per_port;
        if (kind == 0) begin
          channels.push_back(base + 1);
          channels.push_back(base + ch_per_port / 2 + 1);
        end else begin
          channels.push_back(base + 2);
          channels.push_back(base + ch_per_port - 1);
        end
      end
    endfunction

    function bit [31:0] rm_word_bits(ref int channels[$], input int word);
      bit [31:0] bits = 0;
      foreach (channels[i]) if (channels[i] / 32 == word) bits[channels[i]%32] = 1'b1;
      return bits;
    endfunction

    // One one-step window on the committed or newest set, with a hit on each given channel
    task rm_window(ref int channels[$]);
      string what = rm_what;
      int t0 = vif.next_cycle + 8;
      bit commit_taken = rm_pending;
      rm_what = {what, ", run"};
      rm_set(RmCtrl, 32'h0);
      rm_busy = 1;
      rm_tag = timing.window_start(t0);
      foreach (channels[i]) begin
        int port = channels[i] / ch_per_port;
        dig[port].push(t0 + 4 + i, hit_word(rm_tag, channels[i], 0, RmAmp));
      end
      void'(timing.window_start(t0 + 24));
      if (stim_end < t0 + RmPeriod + RmLatency) stim_end = t0 + RmPeriod + RmLatency;
      wait_until(t0 + 2);

      // Not paused while running, nor with PAUSE set while the window is open
      rm_what = {what, ", running"};
      rm_table_cmd(2);
      rm_what = {what, ", refused TBL_CMD while running"};
      rm_staging_unchanged();
      rm_what = {what, ", pause"};
      rm_set(RmCtrl, 32'h1);
      rm_what = {what, ", window open"};
      rm_table_cmd(2);
      rm_what = {what, ", refused TBL_CMD with the window open"};
      rm_staging_unchanged();

      if (commit_taken) begin
        rm_entry_period = '{int'(rm_value[RmStepPeriod])};
        rm_entry_cost = '{rm_cost()};
        rm_pending = 0;
      end
      rm_pq_used = 1;
      rm_what = what;
      rm_wait_paused(t0 + RmPeriod + RmDelay + 40);
    endtask

    task rm_wait_paused(int from);
      string what = rm_what;
      bit [31:0] status;
      int polls = 0;
      wait_until(from);
      do begin
        rm_what = {what, ", paused poll"};
        rm_read(RmStatus, status, 0);
        polls++;
        if (!status[0]) wait_cycles(16);
      end while (!status[0] && polls < 200);
      rm_check(status[0], $sformatf("%s: engine not paused after the window", what));
      rm_busy = 0;
      wait_cycles(8);
      rm_what = {what, ", after the window"};
      rm_expect_status();
    endtask

    // Nine one-step windows back to back with TREADY low, so the ninth record finds the record
    // FIFO full
    task rm_record_burst();
      string what = rm_what;
      int t0 = vif.next_cycle + 8;
      int last = t0 + 8 * RmPeriod;
      bit commit_taken = rm_pending;
      rm_what = {what, ", run"};
      rm_set(RmCtrl, 32'h0);
      rm_busy = 1;
      sink.hold_until = last + RmPeriod + RmDelay + 200;
      for (int w = 0; w < 9; w++) void'(timing.window_start(t0 + w * RmPeriod));
      if (stim_end < last + RmPeriod + RmLatency) stim_end = last + RmPeriod + RmLatency;

      // A start is refused while PAUSE is set, so the pause waits for the last start
      wait_until(last + 2);
      rm_what = {what, ", pause"};
      rm_set(RmCtrl, 32'h1);
      if (commit_taken) begin
        rm_entry_period = '{int'(rm_value[RmStepPeriod])};
        rm_entry_cost = '{rm_cost()};
        rm_pending = 0;
      end
      rm_what = what;
      rm_wait_paused(sink.hold_until + 40);
    endtask

    // ========================================================================
    // TEST
    // ========================================================================
    task test_regmap_walk();
      bit [31:0] data;
      bit [31:0] words[4];
      bit [31:0] values[$];
      int mask_set[$];
      int stuck_set[$];
      int index;

      rm_build_map();
      rm_reset_state();

      // FIRST CYCLES AND INIT EDGES
      $display("REGMAP %0d: first cycles and init edges", vif.cycle_now);
      rm_gap = 0;
      rm_what = "ID in cycle 0";
      rm_expect(RmId, 32'hCB5E_0100, '1);
      rm_what = "STATUS during init";
      rm_expect_status();
      rm_at(RmInitCycles - 2);
      rm_what = "STATUS with first access in the last init cycle";
      rm_expect_status();

      rm_reset(1, RmId, 0, 2);
      rm_at(RmInitCycles - 1);
      rm_what = "set up in the last init cycle";
      rm_table_cmd(2);
      rm_init_done = 1;
      rm_what = "STATUS after init";
      rm_expect_status();

      // RESET VALUES AND DECODE
      $display("REGMAP %0d: reset values and decode", vif.cycle_now);
      rm_what = "reset value";
      rm_check_all();
      for (int addr = 0; addr < 16'h400; addr += 4) begin
        if (rm_find(16'(addr)) >= 0) continue;
        rm_what = "unmapped";
        rm_read(16'(addr), data, 1);
        rm_write(16'(addr), 32'h0, 1);
      end
      foreach (rm_map[i]) begin
        for (int b = 10; b < 16; b++) begin
          rm_what = {rm_name[rm_map[i].addr], " with a high address bit"};
          rm_read(rm_map[i].addr | 16'(1 << b), data, 1);
          rm_write(rm_map[i].addr | 16'(1 << b), 32'h0, 1);
        end
        for (int offset = 1; offset < 4; offset++) begin
          rm_what = {rm_name[rm_map[i].addr], " unaligned"};
          rm_read(rm_map[i].addr + 16'(offset), data, 1);
        end
      end
      rm_what = "after unmapped accesses";
      rm_check_all();

      rm_reset(2, RmTblData, 32'h5A5A_A5A5, 1);
      rm_at(RmInitCycles - 1);
      rm_init_done = 1;
      rm_what = "STATUS with first access in the first cycle after init";
      rm_expect_status();
      rm_what = "write set up in reset";
      rm_expect_reg(RmTblData);

      rm_reset(0);
      rm_at(RmInitCycles);
      rm_init_done = 1;
      rm_what = "set up in the first cycle after init";
      rm_table_cmd(2);
      rm_what = "after init";
      rm_expect_status();

      // SCRUB ROWS
      $display("REGMAP %0d: scrub rows", vif.cycle_now);
      words = '{0, 0, 0, 0};
      for (int core = 0; core < num_cores; core++) begin
        for (int row = 0; row < RmScrubRows; row++) begin
          words[0] = 32'(core * 512 + row) * 32'h0101_0101;
          rm_what = "scrub row";
          rm_row_write(1, core * 512 + row, words);
        end
      end

      // READ-WRITE AND SHADOW WALKS
      $display("REGMAP %0d: read-write and shadow walks", vif.cycle_now);
      foreach (rm_map[i]) begin
        if (rm_map[i].access == RmShadow ||
            (rm_map[i].access == RmReadWrite && rm_map[i].addr != RmCtrl))
          rm_walk(i);
      end
      index = rm_find(RmCtrl);
      rm_patterns(rm_map[index].fields, values);
      values.push_back(32'hFFFF_FFFD);
      values.push_back(32'h1);
      foreach (values[i]) begin
        int set_cycle;
        rm_what = "walk";
        rm_try(index, values[i]);
        set_cycle = rm_done;
        if (values[i][1]) begin
          rm_what = "SCRUB_EN off";
          rm_set(RmCtrl, 32'h1);
          rm_scrub_rows += (rm_done - set_cycle) / 3 + 1;
          wait_cycles(4);
        end
      end
      rm_check(rm_scrub_rows <= RmScrubRows, $sformatf(
               "SCRUB_EN walk may have scrubbed %0d rows, %0d loaded", rm_scrub_rows, RmScrubRows));
      wait_cycles(16);
      rm_what = "after the CTRL walk";
      rm_check_all();

      // W1C WITH NOTHING SET
      $display("REGMAP %0d: w1c with nothing set", vif.cycle_now);
      foreach (rm_map[i]) begin
        if (rm_map[i].access != RmClear) continue;
        rm_patterns(rm_map[i].fields | 32'h8000_0000, values);
        foreach (values[k]) begin
          rm_what = "clear nothing set";
          rm_try(i, values[k]);
        end
      end

      // PARTIAL STROBES, UNALIGNED WRITES, READ-ONLY WRITES
      $display("REGMAP %0d: partial strobes, unaligned writes, read-only writes", vif.cycle_now);
      rm_what = "ahead of the refusals";
      rm_commit(1);
      foreach (rm_map[i]) begin
        rm_reg_t r = rm_map[i];
        bit [31:0] other = ~rm_value[r.addr];
        if (r.low <= r.high) other = rm_value[r.addr] == 32'(r.high) ? 32'(r.low) : 32'(r.high);
        if (r.addr == RmCommit) other = 32'h1;
        if (r.addr == RmTblCmd) other = 32'h2;
        if (r.access == RmReadOnly) begin
          rm_what = {rm_name[r.addr], " read-only"};
          rm_write(r.addr, 32'hFFFF_FFFF, 1);
          rm_write(r.addr, 32'h0, 1);
        end else if (r.addr != RmCommit) begin
          for (int s = 0; s < 15; s++) begin
            rm_what = {rm_name[r.addr], " partial PSTRB"};
            rm_write(r.addr, other, 1, 4'(s));
          end
        end
        for (int offset = 1; offset < 4; offset++) begin
          rm_what = {rm_name[r.addr], " unaligned"};
          rm_write(r.addr + 16'(offset), other, 1);
        end
        if (r.addr == RmStatus) begin
          rm_what = {rm_name[r.addr], " after refused writes"};
          rm_expect_status();
        end else begin
          rm_what = {rm_name[r.addr], " after refused writes"};
          rm_expect_reg(r.addr);
        end
      end
      rm_what = "after refused writes";
      rm_check_all();

      // READS WITH STROBES AND PROTECTION
      $display("REGMAP %0d: reads with strobes and protection", vif.cycle_now);
      for (int s = 1; s < 16; s++) begin
        rm_what = "read with PSTRB set";
        rm_expect(RmId, 32'hCB5E_0100, '1, 4'(s));
      end
      for (int p = 0; p < 8; p++) begin
        rm_prot = p;
        rm_what = $sformatf("PPROT %0d", p);
        rm_set(RmTblData + 4, 32'h1111_1111 * 32'(p + 1));
        rm_expect_reg(RmTblData + 4);
      end
      rm_prot = -1;

      // BACK TO BACK AND IDLE GAPS
      $display("REGMAP %0d: back to back and idle gaps", vif.cycle_now);
      for (int gap = 0; gap < 4; gap++) begin
        rm_gap = gap;
        rm_what = "gap";
        rm_set(RmTblData + 8, 32'hC0DE_0000 | 32'(gap));
        rm_expect_reg(RmTblData + 8);
        rm_set(RmTblData + 8, 32'hFACE_0000 | 32'(gap));
        rm_set(RmTblData + 12, 32'hBEAD_0000 | 32'(gap));
        rm_expect_reg(RmTblData + 8);
        rm_expect_reg(RmTblData + 12);
      end
      rm_gap = 0;

      // COMMIT
      $display("REGMAP %0d: commit", vif.cycle_now);
      rm_what = "write of 0";
      rm_commit(0);
      rm_what = "bit 0 clear";
      rm_commit(32'h2);
      rm_what = "bit 0 clear";
      rm_commit(32'hFFFF_FFFE);
      rm_what = "every bit set";
      rm_commit(32'hFFFF_FFFF);
      rm_what = "period at the default cost";
      rm_set(RmStepPeriod, 82);
      rm_what = "cost equal to the period";
      rm_commit(1);
      rm_what = "write of 0 with the shadows refused";
      rm_commit(0);
      rm_what = "period one above the cost";
      rm_set(RmStepPeriod, 83);
      rm_what = "cost one below the period";
      rm_commit(1);
      rm_what = "default period";
      rm_set(RmStepPeriod, 96);
      rm_what = "cap";
      rm_set(RmShedInputs, 54);
      rm_what = "SHED_INPUTS at the period";
      rm_commit(1);
      rm_what = "cap";
      rm_set(RmShedInputs, 53);
      rm_what = "SHED_INPUTS below the period";
      rm_commit(1);
      rm_what = "cap";
      rm_set(RmShedInputs, 40);
      rm_set(RmShedSpikes1, 30);
      rm_what = "SHED_SPIKES1 at the period";
      rm_commit(1);
      rm_what = "cap";
      rm_set(RmShedSpikes1, 29);
      rm_what = "SHED_SPIKES1 below the period";
      rm_commit(1);
      rm_what = "cap";
      rm_set(RmShedSpikes1, 16);
      rm_set(RmShedSpikes2, 22);
      rm_what = "SHED_SPIKES2 at the period";
      rm_commit(1);
      rm_what = "cap";
      rm_set(RmShedSpikes2, 21);
      rm_what = "SHED_SPIKES2 below the period";
      rm_commit(1);
      rm_what = "cap";
      rm_set(RmShedSpikes2, 8);
      rm_what = "defaults";
      rm_commit(1);
      rm_what = "refused shadow write with commit pending";
      rm_write(RmWinLength, 0, 1);
      rm_what = "shadow write above the field with commit pending";
      rm_write(RmWinLength, 32'h200 | 16, 1);
      rm_what = "negative threshold with commit pending";
      rm_write(16'h024, 32'hFFFF_FC00, 1);
      rm_what = "partial shadow write with commit pending";
      rm_write(RmWinLength, 16, 1, 4'h7);
      rm_what = "live register with commit pending";
      rm_set(RmMaskCfg, rm_value[RmMaskCfg]);
      rm_what = "CTRL with commit pending";
      rm_set(RmCtrl, 1);
      rm_what = "commit pending kept";
      rm_expect_status();

      // TABLE COMMANDS
      $display("REGMAP %0d: table commands", vif.cycle_now);
      rm_select(0, 3);
      rm_what = "command 0";
      rm_table_cmd(0);
      rm_what = "command 3";
      rm_table_cmd(3);
      rm_what = "partial PSTRB";
      rm_table_cmd(1, 4'h7);
      rm_what = "partial PSTRB";
      rm_table_cmd(2, 4'hE);
      rm_what = "refused commands";
      rm_staging_unchanged();
      for (int t = 0; t < 4; t++) begin
        int edges[$];
        case (t)
          0: edges = '{num_channels() - 1, num_channels(), 4095};
          1: begin
            for (int core = 0; core < 8; core++) begin
              if (rm_core_rows(core) > 0) edges.push_back(core * 512 + rm_core_rows(core) - 1);
              edges.push_back(core * 512 + rm_core_rows(core));
            end
          end
          2: begin
            for (int layer = 0; layer < 4; layer++) begin
              if (rm_layer_size(layer) > 0) edges.push_back(layer * 256 + rm_layer_size(layer) - 1);
              edges.push_back(layer * 256 + rm_layer_size(layer));
            end
          end
          default: edges = '{0, 1, 4095};
        endcase
        foreach (edges[e]) begin
          words = '{32'h0000_1234 ^ 32'(e), 32'h1, 32'h2, 32'h3};
          if (t == 0) words[0] = 32'h0000_3C00 | 32'(e);
          rm_select(t, edges[e]);
          rm_stage(words, 4);
          rm_what = "index edge, write";
          rm_table_cmd(1);
          rm_what = "index edge, write";
          rm_staging_unchanged();
          words = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
          rm_stage(words, 4);
          rm_what = "index edge, read";
          rm_table_cmd(2);
          rm_what = "index edge, read";
          rm_staging_unchanged();
        end
      end

      // Channel row, walking ones and zeros over its fields
      rm_patterns(32'h03FF_FFFF, values);
      foreach (values[i]) begin
        words = '{values[i], 0, 0, 0};
        rm_what = "channel walk";
        rm_row_write(0, 3, words);
        rm_what = "channel walk";
        rm_row_check(0, 3);
      end

      // Weight row, one walking bit in every word
      for (int b = 0; b < 32; b++) begin
        for (int k = 0; k < 4; k++) words[k] = 32'h1 << ((b + 8 * k) % 32);
        rm_what = "weight walk";
        rm_row_write(1, (num_cores - 1) * 512 + 5, words);
        rm_what = "weight walk";
        rm_row_check(1, (num_cores - 1) * 512 + 5);
        for (int k = 0; k < 4; k++) words[k] = ~words[k];
        rm_what = "weight walk";
        rm_row_write(1, (num_cores - 1) * 512 + 5, words);
        rm_what = "weight walk";
        rm_row_check(1, (num_cores - 1) * 512 + 5);
      end

      // Neuron row
      rm_patterns(32'h00FF_7FFF, values);
      foreach (values[i]) begin
        words = '{values[i], 0, 0, 0};
        rm_what = "neuron walk";
        rm_row_write(2, 2 * 256 + 1, words);
        rm_what = "neuron walk";
        rm_row_check(2, 2 * 256 + 1);
      end

      // Fan-in of one input
      begin
        int fan[$];
        int target = 10;
        for (int p = 0; p < num_ports; p++) begin
          fan.push_back(p * ch_per_port);
          fan.push_back(p * ch_per_port + 3);
          fan.push_back(p * ch_per_port + 4);
        end
        foreach (fan[i]) begin
          words = '{32'h0100_0000 | 32'(target) << 16 | 32'(i), 0, 0, 0};
          rm_what = "fan-in";
          rm_row_write(0, fan[i], words);
          rm_what = "fan-in";
          rm_row_check(0, fan[i]);
        end
        words = '{32'h0100_0000 | 32'(target) << 16 | 32'h77, 0, 0, 0};
        rm_what = "fan-in, remap of a mapped channel";
        rm_row_write(0, fan[3], words);
        rm_what = "fan-in, unmap";
        rm_row_write(0, fan[0], '{32'(target) << 16, 0, 0, 0});
        rm_what = "fan-in, into the freed place";
        rm_row_write(0, fan[4], words);
        rm_what = "fan-in";
        rm_row_check(0, fan[4]);
        words = '{32'h0100_0000 | 32'(rm_inputs() - 1) << 16, 0, 0, 0};
        rm_what = "last input";
        rm_row_write(0, fan[0], words);
        words = '{32'h0100_0000 | 32'(rm_inputs() % 256) << 16, 0, 0, 0};
        if (rm_inputs() < 256) begin
          rm_what = "input past the last";
          rm_row_write(0, fan[0], words);
        end
        rm_what = "after the input check";
        rm_row_check(0, fan[0]);
        foreach (fan[i]) begin
          rm_what = "fan-in, clean up";
          rm_row_write(0, fan[i], '{32'h0, 0, 0, 0});
        end
      end

      // Not paused
      rm_what = "ahead of the pause case";
      rm_row_write(0, 3, '{32'h0000_0101, 0, 0, 0});
      rm_what = "run";
      rm_set(RmCtrl, 0);
      rm_what = "while running";
      rm_table_cmd(1);
      rm_what = "while running";
      rm_table_cmd(2);
      rm_what = "while running";
      rm_staging_unchanged();
      rm_what = "pause";
      rm_set(RmCtrl, 1);
      rm_what = "paused again";
      rm_row_check(0, 3);
      rm_what = "after the table commands";
      rm_check_all();

      // WINDOWS
      $display("REGMAP %0d: windows", vif.cycle_now);
      // Mask channels have pedestal and threshold 0, so every hit counts for occupancy
      rm_channels(0, mask_set);
      rm_channels(1, stuck_set);
      foreach (mask_set[i]) begin
        rm_what = "mask channel";
        rm_row_write(0, mask_set[i], '{32'(i % 4) << 16, 0, 0, 0});
      end
      rm_what = "window";
      rm_set(RmWinLength, 1);
      rm_set(RmTrigLatency, 1);
      rm_commit(1);
      rm_what = "window";
      rm_set(RmStepBudget, 0);
      rm_what = "MASK_ON 1, stuck detection off";
      rm_set(RmMaskCfg, 32'h0000_0801);
      rm_what = "clear";
      rm_set(RmIrqStatus, 32'hFFF);
      rm_value[RmIrqStatus] = 0;
      rm_snapshot(RmCounterBase, 29);
      void'(timing.window_start(vif.next_cycle + 4));
      wait_cycles(8);
      rm_what = "mask window";
      rm_window(mask_set);

      rm_value[RmIrqStatus] = 32'(1 << RmIrqWinRefused | 1 << RmIrqOverrun | 1 << RmIrqTrigLate |
                                  1 << RmIrqRecord);
      rm_what = "[Interrupt status] after the mask window";
      rm_expect_reg(RmIrqStatus);
      for (int k = 0; k < 8; k++) begin
        rm_value[RmMaskStatus+16'(4*k)] = rm_word_bits(mask_set, k);
        rm_what = "[Noise conditioner] mask window, MASK_STATUS";
        rm_expect_reg(RmMaskStatus + 16'(4 * k));
        rm_what = "[Noise conditioner] mask window, STUCK_STATUS";
        rm_expect_reg(RmStuckStatus + 16'(4 * k));
      end

      // COMMIT against the allocated entry, both ways
      rm_what = "entry check";
      rm_set(RmStepPeriod, 200);
      rm_set(RmShedInputs, 54);
      rm_what = "shadow cost at the entry period";
      rm_commit(1);
      rm_what = "entry check";
      rm_set(RmShedInputs, 53);
      rm_what = "shadow cost below the entry period";
      rm_commit(1);
      rm_what = "entry check";
      rm_set(RmShedInputs, 0);
      rm_set(RmShedSpikes1, 0);
      rm_set(RmShedSpikes2, 0);
      rm_set(RmStepPeriod, 82);
      rm_what = "entry cost at the shadow period";
      rm_commit(1);
      rm_what = "entry check";
      rm_set(RmStepPeriod, 83);
      rm_what = "entry cost below the shadow period";
      rm_commit(1);
      rm_what = "entry check";
      rm_set(RmStepPeriod, RmPeriod);
      rm_set(RmShedInputs, 40);
      rm_set(RmShedSpikes1, 16);
      rm_set(RmShedSpikes2, 8);
      rm_what = "window set again";
      rm_commit(1);

      rm_what = "MASK_ON 0, STUCK_STEPS 1";
      rm_set(RmMaskCfg, 32'h0001_0800);
      rm_what = "stuck window";
      rm_window(stuck_set);
      rm_value[RmIrqStatus] |= 32'(1 << RmIrqStuck);
      for (int k = 0; k < 8; k++) begin
        rm_value[RmStuckStatus+16'(4*k)] = rm_word_bits(stuck_set, k);
        rm_what = "[Noise conditioner] stuck window, MASK_STATUS";
        rm_expect_reg(RmMaskStatus + 16'(4 * k));
        rm_what = "[Noise conditioner] stuck window, STUCK_STATUS";
        rm_expect_reg(RmStuckStatus + 16'(4 * k));
      end
      rm_what = "[Interrupt status] after the stuck window";
      rm_expect_reg(RmIrqStatus);

      // RELEASE_DELAY 0 releases every step before it is complete
      rm_what = "burst set";
      rm_set(16'h01C, 0);
      rm_commit(1);
      rm_what = "record burst";
      rm_record_burst();
      rm_value[RmIrqStatus] |= 32'(1 << RmIrqRecDrop | 1 << RmIrqReleaseMiss);
      rm_what = "[Interrupt status] after the record burst";
      rm_expect_reg(RmIrqStatus);
      rm_what = "window set again";
      rm_set(16'h01C, RmDelay);
      rm_commit(1);

      // Read-only words with content
      rm_snapshot(RmCounterBase, 29);
      for (int k = 0; k < 8; k++) begin
        rm_what = "MASK_STATUS with content";
        rm_write(RmMaskStatus + 16'(4 * k), 32'h0, 1);
        rm_write(RmMaskStatus + 16'(4 * k), 32'hFFFF_FFFF, 1);
      end
      for (int i = 0; i < 29; i++) begin
        rm_what = {rm_counter_names[i], " with content"};
        rm_write(RmCounterBase + 16'(4 * i), 32'h0, 1);
        rm_write(RmCounterBase + 16'(4 * i), 32'hFFFF_FFFF, 1);
      end
      rm_what = "read-only words with content";
      rm_check_all();

      // IRQ_STATUS, cleared only by a one
      index = rm_find(RmIrqStatus);
      rm_what = "clear nothing";
      rm_try(index, 32'h0);
      rm_what = "outside the field";
      rm_try(index, 32'hFFFF_F000);
      for (int b = 0; b < 12; b++) if (!rm_value[RmIrqStatus][b]) begin
        rm_what = "clear bit";
        rm_try(index, 32'h1 << b);
      end
      for (int s = 0; s < 15; s++) begin
        rm_what = "IRQ_STATUS partial PSTRB";
        rm_write(RmIrqStatus, 32'hFFF, 1, 4'(s));
      end
      rm_what = "IRQ_STATUS unaligned";
      rm_write(RmIrqStatus + 1, 32'hFFF, 1);
      rm_what = "[Interrupt status] after refused clears";
      rm_expect_reg(RmIrqStatus);
      index = rm_find(RmIrqEnable);
      for (int b = 0; b < 12; b++) begin
        rm_what = "irq per bit";
        rm_try(index, 32'h1 << b);
      end
      rm_what = "irq all bits";
      rm_try(index, 32'hFFF);
      index = rm_find(RmIrqStatus);
      for (int b = 0; b < 12; b++) if (rm_value[RmIrqStatus][b]) begin
        rm_what = "clear set bit";
        rm_try(index, 32'h1 << b);
      end
      rm_what = "irq off";
      rm_try(rm_find(RmIrqEnable), 32'h0);

      // STUCK_STATUS, cleared by a one at the next seal update
      for (int k = 0; k < 8; k++) begin
        bit [31:0] bits = rm_value[RmStuckStatus+16'(4*k)];
        bit [31:0] first = 0;
        int taken = 0;
        for (int b = 0; b < 32; b++) begin
          if (bits[b] && taken % 2 == 0) first[b] = 1'b1;
          if (bits[b]) taken++;
        end
        rm_what = "STUCK_STATUS zero";
        rm_write(RmStuckStatus + 16'(4 * k), 32'h0, 0);
        rm_what = "STUCK_STATUS clear bits not set";
        rm_write(RmStuckStatus + 16'(4 * k), ~bits, 0);
        for (int s = 0; s < 15; s++) begin
          rm_what = "STUCK_STATUS partial PSTRB";
          rm_write(RmStuckStatus + 16'(4 * k), bits, 1, 4'(s));
        end
        rm_what = "STUCK_STATUS unaligned";
        rm_write(RmStuckStatus + 16'(4 * k) + 2, bits, 1);
        if (first != 0) begin
          rm_what = "STUCK_STATUS clear half";
          rm_write(RmStuckStatus + 16'(4 * k), first, 0);
        end
        rm_what = "[Noise conditioner] STUCK_STATUS before the next seal update";
        rm_expect_reg(RmStuckStatus + 16'(4 * k));
        rm_value[RmStuckStatus+16'(4*k)] = bits & ~first;
      end
      begin
        int none[$];
        rm_what = "first clear window";
        rm_window(none);
      end
      for (int k = 0; k < 8; k++) begin
        rm_what = "[Noise conditioner] STUCK_STATUS after the first clear";
        rm_expect_reg(RmStuckStatus + 16'(4 * k));
        rm_what = "STUCK_STATUS clear the rest";
        rm_write(RmStuckStatus + 16'(4 * k), rm_value[RmStuckStatus+16'(4*k)], 0);
        rm_value[RmStuckStatus+16'(4*k)] = 0;
      end
      begin
        int none[$];
        rm_what = "second clear window";
        rm_window(none);
      end
      rm_value[RmIrqStatus] = 32'(1 << RmIrqWinRefused | 1 << RmIrqOverrun | 1 << RmIrqTrigLate |
                                  1 << RmIrqRecord);
      rm_snapshot(RmCounterBase, 29);
      rm_what = "end of the walk";
      rm_check_all();

      $display("REGMAP %0d accesses, %0d checks, %0d failed", rm_accesses, rm_checks, rm_failed);
      release_delay = RmDelay;
    endtask

    task test_regmap_commit_strobe();
      rm_build_map();
      rm_reset_state();
      rm_gap = 0;
      wait_until(RmInitCycles + 2);
      rm_init_done = 1;
      rm_what = "after init";
      rm_expect_status();
      rm_what = "withdraws the reset commit";
      rm_set(RmWinLength, 16);
      for (int s = 0; s < 15; s++) begin
        rm_what = "COMMIT with a partial PSTRB";
        rm_write(RmCommit, 32'hFFFF_FFFF, 1, 4'(s));
        rm_expect_status();
      end
      rm_what = "COMMIT with every strobe";
      rm_commit(1);
      $display("REGMAP %0d accesses, %0d checks, %0d failed", rm_accesses, rm_checks, rm_failed);
    endtask

