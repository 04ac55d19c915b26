// Register map, logs and stimulus classes of the top-level testbench.
package cb_tb_pkg;
  import cb_pkg::*;

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam bit [15:0] RegId = 16'h000;
  localparam bit [15:0] RegCtrl = 16'h004;
  localparam bit [15:0] RegStatus = 16'h008;
  localparam bit [15:0] RegCommit = 16'h00C;
  localparam bit [15:0] RegWinLength = 16'h010;
  localparam bit [15:0] RegStepPeriod = 16'h014;
  localparam bit [15:0] RegHitLatency = 16'h018;
  localparam bit [15:0] RegReleaseDelay = 16'h01C;
  localparam bit [15:0] RegL1Cfg = 16'h020;
  localparam bit [15:0] RegL1Thr = 16'h024;
  localparam bit [15:0] RegL2Cfg = 16'h028;
  localparam bit [15:0] RegL2Thr = 16'h02C;
  localparam bit [15:0] RegRoCfg = 16'h030;
  localparam bit [15:0] RegRoThr = 16'h034;
  localparam bit [15:0] RegClassThr = 16'h038;
  localparam bit [15:0] RegTrigClassMask = 16'h03C;
  localparam bit [15:0] RegTrigLogitThr = 16'h040;
  localparam bit [15:0] RegTrigLatency = 16'h044;
  localparam bit [15:0] RegShedInputs = 16'h048;
  localparam bit [15:0] RegShedSpikes1 = 16'h04C;
  localparam bit [15:0] RegShedSpikes2 = 16'h050;
  localparam bit [15:0] RegMaskCfg = 16'h060;
  localparam bit [15:0] RegReleaseSteps = 16'h064;
  localparam bit [15:0] RegStepBudget = 16'h068;
  localparam bit [15:0] RegIrqStatus = 16'h080;
  localparam bit [15:0] RegIrqEnable = 16'h084;
  localparam bit [15:0] RegCounters = 16'h100;
  localparam bit [15:0] RegMaskStatus = 16'h200;
  localparam bit [15:0] RegStuckStatus = 16'h220;
  localparam bit [15:0] RegTblIndex = 16'h300;
  localparam bit [15:0] RegTblData0 = 16'h304;
  localparam bit [15:0] RegTblCmd = 16'h314;

  // CTRL and STATUS fields
  localparam int CtrlPause = 0;
  localparam int CtrlScrubEn = 1;
  localparam int StatPaused = 0;
  localparam int StatWindowOpen = 1;
  localparam int StatSeqBusy = 2;
  localparam int StatInitBusy = 3;
  localparam int StatCommitPending = 4;

  // Layer configuration fields
  localparam int CfgIf = 8;
  localparam int CfgResetZero = 9;
  localparam int CfgPerNeuronDecay = 10;
  localparam int CfgPerNeuronThr = 11;
  localparam int CfgRecurEn = 12;
  localparam int CfgSpikeMode = 12;
  localparam int CfgRuleLsb = 13;

  localparam int TblCmdWrite = 1;
  localparam int TblCmdRead = 2;

  // Counters in address order from RegCounters
  localparam int NumCounters = 29;
  localparam string CounterName[NumCounters] = '{
      "ACCEPTED",
      "REJ_PARITY",
      "REJ_RANGE",
      "REJ_TIMESTAMP",
      "REJ_DUPLICATE",
      "REJ_THRESHOLD",
      "MASKED",
      "BINNED",
      "SHED",
      "WIN_OPENED",
      "WIN_REFUSED",
      "RELEASE_MISS",
      "STEPS",
      "SHED_STEPS",
      "SPIKES_DROPPED",
      "STEP_OVERRUN",
      "STEP_MAX",
      "RECORDS",
      "RECORDS_DROPPED",
      "TRIGGERS",
      "TRIG_LATE",
      "TRIG_DROPPED",
      "SEC_CORRECTED",
      "DED",
      "PARITY_ERRORS",
      "SCRUB_CORRECTED",
      "SCRUB_DED",
      "POOL_STALL",
      "STUCK_EVENTS"
  };

  function automatic bit [15:0] counter_addr(string name);
    for (int i = 0; i < NumCounters; i++) begin
      if (CounterName[i] == name) return RegCounters + 16'(4 * i);
    end
    $fatal(1, "unknown counter %s", name);
    return 16'hFFFF;
  endfunction

  // Rule encoding of RO_CFG
  localparam int RuleArgmaxCode = 0;
  localparam int RuleFirstCode = 1;
  localparam int RuleThrArgmaxCode = 2;
  localparam int RuleLogitCode = 3;

  // ==========================================================================
  // GEOMETRY, set by the testbench top
  // ==========================================================================
  int num_ports = NumPortsFull;
  int ch_per_port = ChPerPortFull;
  int num_cores = NumCoresFull;
  int core_lanes = CoreLanesFull;

  function automatic int num_channels();
    return num_ports * ch_per_port;
  endfunction

  // Synapse rows per core: W1 in every core, W2 and Wrec in the layer 2 cores, W3 in the
  // readout core
  function automatic int syn_rows(int core);
    int l1_neurons = num_cores * core_lanes;
    if (core < num_cores / 2) return num_channels() + l1_neurons + l1_neurons / 2;
    if (core == num_cores / 2) return num_channels() + l1_neurons / 2;
    return num_channels();
  endfunction

  // ==========================================================================
  // RUN LOGS
  // ==========================================================================
  string stim_lines[$];
  string obs_rec[$];
  int obs_trig[$];
  int obs_rec_cycle[$];
  longint unsigned obs_cnt[string];
  int tb_errors;

  function automatic void stim(string line);
    stim_lines.push_back(line);
  endfunction

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= 40) $display("ERROR: %s", msg);
  endfunction

  function automatic void check(bit cond, string msg);
    if (!cond) tb_error(msg);
  endfunction

  function automatic bit write_lines(string path, ref string lines[$]);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s", path));
      return 0;
    end
    foreach (lines[i]) $fdisplay(fd, "%s", lines[i]);
    $fclose(fd);
    return 1;
  endfunction

  function automatic void split(string line, ref string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) tokens.push_back(word);
  endfunction

  // Lower case without leading zeros, so hex vectors of different widths compare
  function automatic string norm_hex(string value);
    string low = value.tolower();
    int first = 0;
    if (low.len() > 2 && low.substr(0, 1) == "0x") low = low.substr(2, low.len() - 1);
    while (first < low.len() - 1 && low[first] == "0") first++;
    return low.substr(first, low.len() - 1);
  endfunction

  // ==========================================================================
  // HOOK COLLECTOR
  // ==========================================================================
  // Rows arrive per core and layer in step order, so the k-th row of every core of a layer
  // belongs to the k-th step the sequencer finished.
  class cb_hook_collector;
    string step_fields[$];  // S D shed n_in n_s1 n_s2
    int step_gsn[$];
    int step_start[$];
    int step_cycles[$];
    int step_counts[$][3];
    bit step_shed[$];
    string wb_rows[3][NumCoresFull][$];
    string fire_rows[3][NumCoresFull][$];
    string ro_rows[$];
    int gsn_wraps;  // the 16-bit GSN counted on past its wrap
    int gsn_last = -1;

    function void clear();
      gsn_wraps = 0;
      gsn_last = -1;
      step_fields.delete();
      step_gsn.delete();
      step_start.delete();
      step_cycles.delete();
      step_counts.delete();
      step_shed.delete();
      ro_rows.delete();
      for (int l = 0; l < 3; l++) begin
        for (int c = 0; c < NumCoresFull; c++) begin
          wb_rows[l][c].delete();
          fire_rows[l][c].delete();
        end
      end
    endfunction

    function void step(int gsn, int start, int cycles, bit shed, int n_in, int n_s1, int n_s2);
      int counts[3] = '{n_in, n_s1, n_s2};
      gsn += gsn_wraps;
      if (gsn_last >= 0 && gsn < gsn_last - 32768) begin
        gsn_wraps += 65536;
        gsn += 65536;
      end
      gsn_last = gsn;
      step_gsn.push_back(gsn);
      step_start.push_back(start);
      step_cycles.push_back(cycles);
      step_counts.push_back(counts);
      step_shed.push_back(shed);
      step_fields.push_back($sformatf(
                            "%0d %0d %0d %0d %0d %0d", start, cycles, shed, n_in, n_s1, n_s2));
    endfunction

    function void write_back(int core, int layer, string row);
      if (layer < 3 && core < NumCoresFull) wb_rows[layer][core].push_back(row);
    endfunction

    function void fire(int core, int layer, string spikes);
      if (layer < 3 && core < NumCoresFull) fire_rows[layer][core].push_back(spikes);
    endfunction

    function void readout(string values);
      ro_rows.push_back(values);
    endfunction

    // Whole-layer lines, keyed "KIND LAYER GSN"
    function void assemble(ref string lines[string]);
      string layer_name[3] = '{"L1", "L2", "RO"};
      for (int i = 0; i < step_gsn.size(); i++) begin
        lines[$sformatf("STEP %0d", step_gsn[i])] = step_fields[i];
      end
      for (int i = 0; i < ro_rows.size() && i < step_gsn.size(); i++) begin
        lines[$sformatf("RO %0d", step_gsn[i])] = ro_rows[i];
      end
      for (int l = 0; l < 3; l++) begin
        int cores[$];
        int depth_wb = 1 << 30;
        int depth_fire = 1 << 30;
        for (int c = 0; c < NumCoresFull; c++) begin
          if (wb_rows[l][c].size() > 0 || fire_rows[l][c].size() > 0) cores.push_back(c);
        end
        if (cores.size() == 0) continue;
        foreach (cores[j]) begin
          if (wb_rows[l][cores[j]].size() < depth_wb) depth_wb = wb_rows[l][cores[j]].size();
          if (fire_rows[l][cores[j]].size() < depth_fire)
            depth_fire = fire_rows[l][cores[j]].size();
        end
        for (int k = 0; k < depth_wb && k < step_gsn.size(); k++) begin
          string row = "";
          foreach (cores[j]) row = {row, (j == 0) ? "" : " ", wb_rows[l][cores[j]][k]};
          lines[$sformatf("MEM %s %0d", layer_name[l], step_gsn[k])] = row;
        end
        for (int k = 0; k < depth_fire && k < step_gsn.size(); k++) begin
          string bits = "";
          for (int j = cores.size() - 1; j >= 0; j--) bits = {bits, fire_rows[l][cores[j]][k]};
          lines[$sformatf("SPK %s %0d", layer_name[l], step_gsn[k])] = norm_hex(bits);
        end
      end
    endfunction
  endclass

  cb_hook_collector hooks = new();

  // ==========================================================================
  // RESET SEGMENTS
  // ==========================================================================
  // A reset of the engine ends a segment of the run. Its logs are kept and compared with the
  // model on their own, with cycles counted from the reset before it.
  class cb_segment;
    string stim[$];
    string rec[$];
    int rec_cycle[$];
    int trig[$];
    cb_hook_collector hooks;
  endclass

  cb_segment segments[$];
  bit segment_live;  // a cycle out of reset has passed since the last reset

  function automatic void close_segment(int last_cycle);
    cb_segment segment = new();
    stim($sformatf("END %0d", last_cycle));
    segment.stim = stim_lines;
    segment.rec = obs_rec;
    segment.rec_cycle = obs_rec_cycle;
    segment.trig = obs_trig;
    segment.hooks = hooks;
    segments.push_back(segment);
    hooks = new();
    segment_live = 0;
  endfunction

  // Stimulus of every segment, separated by RESET lines
  function automatic void all_stim(ref string lines[$]);
    lines.delete();
    foreach (segments[k]) begin
      foreach (segments[k].stim[i]) lines.push_back(segments[k].stim[i]);
      lines.push_back("RESET");
    end
    foreach (stim_lines[i]) lines.push_back(stim_lines[i]);
  endfunction

  // ==========================================================================
  // SYNAPSE MEMORY ACCESS
  // ==========================================================================
  virtual class cb_mem_handle;
    pure virtual function int width();
    pure virtual function int depth();
    pure virtual function void flip(int addr, int bit_index);
  endclass

  cb_mem_handle mem_probes[string];
  cb_mem_handle ff_probes[string];  // flip-flop RAMs, membranes among them

  // ==========================================================================
  // HIT WORDS
  // ==========================================================================
  function automatic bit [31:0] hit_word(int tag, int channel, int ts, int amp);
    bit [31:0] word;
    word[30:26] = 5'(tag);
    word[25:18] = 8'(channel);
    word[17:8] = 10'(ts);
    word[7:0] = 8'(amp);
    word[31] = ^word[30:0];
    return word;
  endfunction

  typedef struct {
    int step;
    int channel;
    int port;
    int amp;
    int ts;  // stamped timestamp, usually the step
    bit bad_parity;
  } hit_t;

  // ==========================================================================
  // APB HOST
  // ==========================================================================
  class cb_apb_host;
    virtual cb_tb_pins_if vif;
    semaphore lock;
    bit immediate;  // start the next access at the current falling edge
    int timeout = 512;
    bit aborted;  // no PREADY within the time-out
    bit [31:0] staging[4];  // last TBL_DATA values written
    bit staging_known;

    function new(virtual cb_tb_pins_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    task xfer(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rdata,
              output bit err);
      int waited = 0;
      if (aborted) begin
        rdata = 32'hDEAD_BEEF;
        err   = 1;
        return;
      end
      lock.get(1);
      if (!immediate) @(negedge vif.clk);
      immediate = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? data : 32'h0;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      do begin
        @(negedge vif.clk);
        waited++;
      end while (!vif.apb_done && vif.rst_n && waited < timeout);
      rdata = vif.apb_rdata;
      err   = vif.apb_err;
      if (!vif.apb_done) begin
        // A missing PREADY ends every later access at once, so the test fails quickly
        if (vif.rst_n) begin
          tb_error($sformatf("APB access to 0x%03h got no PREADY", addr));
          aborted = 1;
        end
        err   = 1;
        rdata = 32'hDEAD_BEEF;
      end
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      immediate = 1;
      lock.put(1);
    endtask

    task write(bit [15:0] addr, bit [31:0] data, output bit err);
      bit [31:0] rdata;
      xfer(1, addr, data, 4'hF, rdata, err);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, output bit err);
      xfer(0, addr, 32'h0, 4'h0, data, err);
    endtask

    // Write that must end with the given PSLVERR
    task write_expect(bit [15:0] addr, bit [31:0] data, bit expect_err, string what = "");
      bit err;
      write(addr, data, err);
      check(
          err == expect_err, $sformatf(
          "write 0x%03h <- 0x%08h %s: PSLVERR %0d, expected %0d", addr, data, what, err, expect_err
          ));
    endtask

    task read_expect(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                     bit expect_err = 0, string what = "");
      bit [31:0] data;
      bit err;
      read(addr, data, err);
      check(err == expect_err, $sformatf(
            "read 0x%03h %s: PSLVERR %0d, expected %0d", addr, what, err, expect_err));
      check(
          (data & mask) == (expected & mask), $sformatf(
          "read 0x%03h %s: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, what, data, expected, mask
          ));
    endtask

    task set(bit [15:0] addr, bit [31:0] data);
      write_expect(addr, data, 0);
    endtask

    task get(bit [15:0] addr, output bit [31:0] data);
      bit err;
      read(addr, data, err);
    endtask

    // Table rows go through the staging registers; unchanged words are not rewritten.
    task table_write(int table_sel, int index, bit [31:0] words[4], int count, output bit err);
      bit werr;
      write(RegTblIndex, 32'(table_sel) << 16 | 32'(index), werr);
      for (int i = 0; i < count; i++) begin
        if (!staging_known || staging[i] != words[i]) begin
          write(RegTblData0 + 16'(4 * i), words[i], werr);
          staging[i] = words[i];
        end
      end
      staging_known = 1;
      write(RegTblCmd, TblCmdWrite, err);
    endtask

    task table_read(int table_sel, int index, output bit [31:0] words[4], output bit err);
      bit rerr;
      write(RegTblIndex, 32'(table_sel) << 16 | 32'(index), rerr);
      write(RegTblCmd, TblCmdRead, err);
      for (int i = 0; i < 4; i++) read(RegTblData0 + 16'(4 * i), words[i], rerr);
      staging_known = 0;
    endtask

    // Load file of "W <addr hex> <data hex>" lines
    task load_file(string path, output int writes, output int errors);
      int fd;
      string line;
      string tokens[$];
      writes = 0;
      errors = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open load file %s", path));
        errors = 1;
        return;
      end
      while ($fgets(
          line, fd
      )) begin
        bit err;
        split(line, tokens);
        if (tokens.size() == 0) continue;
        if (tokens.size() != 3 || tokens[0] != "W") begin
          tb_error($sformatf("load file %s: cannot parse '%s'", path, line));
          errors++;
          continue;
        end
        write(16'(tokens[1].atohex()), 32'(tokens[2].atohex()), err);
        writes++;
        if (err) errors++;
      end
      $fclose(fd);
      staging_known = 0;
    endtask
  endclass

  // ==========================================================================
  // DIGITIZER
  // ==========================================================================
  // One front-end serializer: words leave in the order they were queued, never before their
  // earliest cycle, one per accepted handshake.
  class cb_digitizer;
    virtual cb_tb_pins_if vif;
    int port;
    int earliest_q[$];
    bit [31:0] word_q[$];
    int last_earliest;
    bit presenting;
    int sent;
    int queued;

    function new(virtual cb_tb_pins_if vif, int port);
      this.vif  = vif;
      this.port = port;
    endfunction

    function void push(int earliest, bit [31:0] word);
      if (earliest < last_earliest) earliest = last_earliest;
      last_earliest = earliest;
      earliest_q.push_back(earliest);
      word_q.push_back(word);
      queued++;
    endfunction

    function void flush();
      earliest_q.delete();
      word_q.delete();
      last_earliest = 0;
      presenting = 0;
    endfunction

    function bit idle();
      return word_q.size() == 0 && !presenting;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (presenting && vif.hit_taken[port]) begin
          presenting = 0;
          void'(earliest_q.pop_front());
          void'(word_q.pop_front());
          sent++;
        end
        if (!presenting && word_q.size() > 0 && earliest_q[0] <= vif.next_cycle) presenting = 1;
        vif.hit_valid[port] = presenting;
        vif.hit_data[port]  = presenting ? word_q[0] : 32'h0;
      end
    endtask
  endclass

  // ==========================================================================
  // TIMING SYSTEM
  // ==========================================================================
  // The tag advances with every window_start pulse and is not reset with the engine.
  class cb_timing_model;
    virtual cb_tb_pins_if vif;
    int tag;
    int ws_cycle[$];
    int ws_tag[$];
    int eos_cycle[$];
    int pulses;

    function new(virtual cb_tb_pins_if vif, int first_tag = 0);
      this.vif = vif;
      tag = first_tag;
    endfunction

    function int window_start(int cycle);
      int t = tag;
      ws_cycle.push_back(cycle);
      ws_tag.push_back(t);
      tag = (tag + 1) % (1 << TagW);
      return t;
    endfunction

    function void end_of_sequence(int cycle);
      eos_cycle.push_back(cycle);
    endfunction

    // The engine acts on both pins one cycle after they are sampled, so these take the cycle
    // in which the start is decided or the eos acts, and drive the pin one cycle earlier
    function int start_in(int start_cycle);
      return window_start(start_cycle - 1);
    endfunction

    function void eos_in(int cycle);
      end_of_sequence(cycle - 1);
    endfunction

    function void flush();
      ws_cycle.delete();
      ws_tag.delete();
      eos_cycle.delete();
    endfunction

    function bit idle();
      return ws_cycle.size() == 0 && eos_cycle.size() == 0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        vif.window_start = 1'b0;
        vif.eos = 1'b0;
        while (ws_cycle.size() > 0 && ws_cycle[0] < vif.next_cycle) begin
          tb_error($sformatf("window_start for cycle %0d missed", ws_cycle[0]));
          void'(ws_cycle.pop_front());
          void'(ws_tag.pop_front());
        end
        while (eos_cycle.size() > 0 && eos_cycle[0] < vif.next_cycle) begin
          tb_error($sformatf("eos for cycle %0d missed", eos_cycle[0]));
          void'(eos_cycle.pop_front());
        end
        if (ws_cycle.size() > 0 && ws_cycle[0] == vif.next_cycle) begin
          vif.window_start = 1'b1;
          vif.window_tag   = 5'(ws_tag[0]);
          void'(ws_cycle.pop_front());
          void'(ws_tag.pop_front());
          pulses++;
        end
        if (eos_cycle.size() > 0 && eos_cycle[0] == vif.next_cycle) begin
          vif.eos = 1'b1;
          void'(eos_cycle.pop_front());
        end
      end
    endtask
  endclass

  // ==========================================================================
  // AXI4-STREAM SINK
  // ==========================================================================
  class cb_axis_sink;
    virtual cb_tb_pins_if vif;
    int ready_percent = 100;
    int hold_until = -1;  // TREADY low before this cycle

    function new(virtual cb_tb_pins_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.next_cycle < hold_until) vif.m_axis_tready = 1'b0;
        else if (ready_percent >= 100) vif.m_axis_tready = 1'b1;
        else vif.m_axis_tready = ($urandom_range(99) < ready_percent);
      end
    endtask
  endclass

  // ==========================================================================
  // SHOWERS AND NOISE
  // ==========================================================================
  typedef enum int {
    ShowerNone,
    ShowerNarrow,  // electromagnetic core, a few channels, short
    ShowerWide,    // hadronic, broad and long
    ShowerDouble,  // two cores 40 channels apart
    ShowerLate,    // flat band rising in the second half of the window
    ShowerDense    // every channel, full scale
  } shower_e;

  class cb_shower_gen;
    shower_e kind = ShowerNarrow;
    int centre = 100;
    int peak = 220;
    int pedestal = 8;

    // Noise
    int noise_permille = 20;  // pedestal hits per channel and step
    int hot[$];  // random amplitude every step
    int stuck[$];  // same amplitude every step
    int stuck_amp = 90;
    int burst_first = -1;  // pile-up burst steps
    int burst_last = -1;
    int burst_low = 0;
    int burst_high = -1;
    int malformed_permille = 0;  // per step and port

    static function real profile(shower_e kind, int step, int length);
      real t;
      case (kind)
        ShowerNarrow, ShowerDouble: begin
          if (step < 2) return 0.5 + 0.25 * step;
          return $exp(-(step - 2) / 3.0);
        end
        ShowerWide: begin
          if (step < 4) return 0.3 + 0.15 * step;
          return $exp(-(step - 4) / 8.0);
        end
        ShowerLate: begin
          t = step - length / 2.0;
          if (t < 0) return 0.05;
          return 1.0 - $exp(-(t + 1) / 2.0);
        end
        ShowerDense: return 1.0;
        default: return 0.0;
      endcase
    endfunction

    function real spread(int channel);
      real d = channel - centre;
      case (kind)
        ShowerNarrow: return $exp(-(d * d) / (2.0 * 2.5 * 2.5));
        ShowerWide: return $exp(-(d * d) / (2.0 * 12.0 * 12.0));
        ShowerDouble: begin
          real d2 = channel - centre - 40;
          return $exp(-(d * d) / 8.0) + 0.8 * $exp(-(d2 * d2) / 8.0);
        end
        ShowerLate: return (d >= -16 && d < 16) ? 0.7 : 0.0;
        ShowerDense: return 1.0;
        default: return 0.0;
      endcase
    endfunction

    // Hits of one step, in channel order with pile-up repeats next to each other
    function void step_hits(int step, int length, ref hit_t hits[$]);
      int  nch = num_channels();
      real time_scale = profile(kind, step, length);
      for (int ch = 0; ch < nch; ch++) begin
        int  amp = -1;
        real signal = peak * time_scale * spread(ch);
        if (signal >= 4.0) amp = pedestal + int'(signal) + int'($urandom_range(4));
        else if ($urandom_range(999) < noise_permille) amp = pedestal + int'($urandom_range(6));
        foreach (hot[i]) if (hot[i] == ch) amp = 30 + int'($urandom_range(170));
        foreach (stuck[i]) if (stuck[i] == ch) amp = stuck_amp;
        if (step >= burst_first && step <= burst_last && ch >= burst_low && ch <= burst_high) begin
          int extra = 1 + int'($urandom_range(2));
          if (amp < 0) amp = 40 + int'($urandom_range(100));
          for (int k = 0; k < extra; k++) begin
            add_hit(hits, step, ch, 20 + int'($urandom_range(60)) + k);
          end
        end
        if (amp >= 0) add_hit(hits, step, ch, amp > 255 ? 255 : amp);
      end
      if (malformed_permille > 0) begin
        for (int p = 0; p < num_ports; p++) begin
          if ($urandom_range(999) < malformed_permille) add_malformed(hits, step, length, p);
        end
      end
    endfunction

    static function void add_hit(ref hit_t hits[$], input int step, int channel, int amp);
      hit_t h;
      h.step = step;
      h.channel = channel;
      h.port = channel / ch_per_port;
      h.amp = amp;
      h.ts = step;
      h.bad_parity = 0;
      hits.push_back(h);
    endfunction

    // One malformed word of each kind in turn
    function void add_malformed(ref hit_t hits[$], input int step, int length, int port);
      hit_t h;
      int   kind_sel = $urandom_range(3);
      h.step = step;
      h.port = port;
      h.channel = port * ch_per_port + int'($urandom_range(ch_per_port - 1));
      h.amp = 20 + int'($urandom_range(200));
      h.ts = step;
      h.bad_parity = 0;
      case (kind_sel)
        0: h.bad_parity = 1;
        1:
        h.channel = ((port + 1) % num_ports) * ch_per_port + int'($urandom_range(ch_per_port - 1));
        2: h.ts = length + int'($urandom_range(20));
        default: hits.push_back(h);  // sent twice, so the second is a duplicate
      endcase
      hits.push_back(h);
    endfunction
  endclass

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  class cb_scoreboard;
    string exp_lines[string];  // keyed like the collector's lines
    string exp_streams[string];  // "KIND LAYER" of every expected stream
    string exp_rec[$];
    int exp_trig[$];
    longint unsigned exp_cnt[string];
    longint unsigned exp_cnt_low[string];  // counters known only as a range
    longint unsigned exp_cnt_high[string];
    int errors;
    int compared;
    string label = "";  // segment name in messages
    int cut = -1;  // results after this cycle are not compared
    int trigger_cut = -1;  // the same for triggers, the first reset cycle when it is compared
    int limits;  // stuck clears the model found at the slot limit
    bit ports_only = $test$plusargs("ports_only");  // netlist run, no hooks

    // Results the model cannot predict, checked by the test itself
    bit [63:0] rec_ignore[int];  // record bits, by record number
    bit cnt_ignore[string];

    // Steps and triggers the model leaves out after a pool stall
    int skip_first[$];
    int skip_last[$];
    int trig_skip_first[$];
    int trig_skip_last[$];

    // Register reads by "cycle addr": value and mask, or a counter range
    bit [31:0] exp_read_value[string];
    bit [31:0] exp_read_mask[string];
    bit exp_read_err[string];
    longint unsigned exp_read_low[string];
    longint unsigned exp_read_high[string];

    int stream_errors[string];
    int stream_items[string];

    function void fail(string msg);
      errors++;
      if (errors <= 30) $display("MISMATCH: %s%s", label, msg);
    endfunction

    function void count(string stream, bit ok);
      if (!stream_items.exists(stream)) begin
        stream_items[stream]  = 0;
        stream_errors[stream] = 0;
      end
      stream_items[stream]++;
      if (!ok) stream_errors[stream]++;
    endfunction

    function void summary();
      foreach (stream_items[k]) begin
        $display("SCOREBOARD %s%-8s %5d compared, %5d mismatches", label, k, stream_items[k],
                 stream_errors[k]);
      end
    endfunction

    // Lines of one segment. A file without SEGMENT lines holds the final segment only.
    function bit load(string path, int index = 0, int final_index = 0);
      int fd;
      string line;
      string tokens[$];
      int current = final_index;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("no expect file %s", path));
        return 0;
      end
      while ($fgets(
          line, fd
      )) begin
        split(line, tokens);
        if (tokens.size() == 0) continue;
        if (tokens[0] == "SEGMENT" && tokens.size() == 2) begin
          current = tokens[1].atoi();
          continue;
        end
        if (current != index) continue;
        if (ports_only && tokens[0] inside {"STEP", "MEM", "SPK", "RO"}) continue;
        if (tokens[0] == "STEP" && tokens.size() == 10) begin
          // win_seq and step are not visible at the hooks
          exp_lines[{
            "STEP ", tokens[1]
          }] = $sformatf(
              "%0d %0d %0d %0d %0d %0d",
              tokens[4].atoi(),
              tokens[5].atoi(),
              tokens[6].atoi(),
              tokens[7].atoi(),
              tokens[8].atoi(),
              tokens[9].atoi()
          );
          exp_streams["STEP"] = "1";
        end else if ((tokens[0] == "MEM" || tokens[0] == "SPK") && tokens.size() >= 4) begin
          string value = "";
          if (tokens[0] == "SPK") value = norm_hex(tokens[3]);
          else begin
            for (int i = 3; i < tokens.size(); i++) begin
              value = {value, (i == 3) ? "" : " ", $sformatf("%04h", 16'(tokens[i].atohex()))};
            end
          end
          exp_lines[{tokens[0], " ", tokens[2], " ", tokens[1]}] = value;
          exp_streams[{tokens[0], " ", tokens[2]}] = "1";
        end else if (tokens[0] == "RO" && tokens.size() >= 3) begin
          string value = "";
          for (int i = 2; i < tokens.size(); i++) begin
            value = {value, (i == 2) ? "" : " ", $sformatf("%04h", 16'(tokens[i].atohex()))};
          end
          exp_lines[{"RO ", tokens[1]}] = value;
          exp_streams["RO"] = "1";
        end else if (tokens[0] == "REC" && (tokens.size() == 3 || tokens.size() == 4)) begin
          exp_rec.push_back(norm_hex(tokens[2]));
          if (tokens.size() == 4) begin
            bit [63:0] mask;
            void'($sscanf(tokens[3], "%h", mask));
            if (rec_ignore.exists(exp_rec.size() - 1)) mask |= rec_ignore[exp_rec.size()-1];
            rec_ignore[exp_rec.size()-1] = mask;
          end
        end else if (tokens[0] == "RD" && tokens.size() == 6) begin
          string key = $sformatf("%0d %0h", tokens[1].atoi(), tokens[2].atohex());
          exp_read_value[key] = 32'(tokens[3].atohex());
          exp_read_mask[key] = 32'(tokens[4].atohex());
          exp_read_err[key] = tokens[5].atoi() != 0;
        end else if (tokens[0] == "RDCNT" && tokens.size() == 5) begin
          string key = $sformatf("%0d %0h", tokens[1].atoi(), tokens[2].atohex());
          exp_read_low[key]  = longint'(tokens[3].atoi());
          exp_read_high[key] = longint'(tokens[4].atoi());
          exp_read_err[key]  = 0;
        end else if (tokens[0] == "SKIP" && tokens.size() == 3) begin
          skip_first.push_back(tokens[1].atoi());
          skip_last.push_back(tokens[2].atoi());
        end else if (tokens[0] == "TRIGSKIP" && tokens.size() == 3) begin
          trig_skip_first.push_back(tokens[1].atoi());
          trig_skip_last.push_back(tokens[2].atoi());
        end else if (tokens[0] == "TRIG" && tokens.size() == 2) begin
          exp_trig.push_back(tokens[1].atoi());
        end else if (tokens[0] == "CNT" && tokens.size() == 3) begin
          exp_cnt[tokens[1]] = tokens[2].atoi();
        end else if (tokens[0] == "CNTRANGE" && tokens.size() == 4) begin
          exp_cnt_low[tokens[1]]  = tokens[2].atoi();
          exp_cnt_high[tokens[1]] = tokens[3].atoi();
        end else if (tokens[0] == "CUT" && tokens.size() == 3) begin
          cut = tokens[1].atoi();
          trigger_cut = tokens[2].atoi();
        end else if (tokens[0] == "LIMIT" && tokens.size() == 5) begin
          limits++;
        end else if (tokens[0] == "PILEUP" && tokens.size() == 7) begin
          // Pile-up sums are checked by the test that planned them
        end else begin
          fail($sformatf("cannot parse expect line '%s'", line));
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    static function void split_sum(string name, ref string parts[$]);
      string part = "";
      parts.delete();
      for (int i = 0; i < name.len(); i++) begin
        if (name[i] == "+") begin
          parts.push_back(part);
          part = "";
        end else part = {part, string'(name[i])};
      end
      parts.push_back(part);
    endfunction

    static function string stream_of(string key);
      string tokens[$];
      split(key, tokens);
      if (tokens[0] == "MEM" || tokens[0] == "SPK") return {tokens[0], " ", tokens[1]};
      return tokens[0];
    endfunction

    function bit skipped(string key);
      string tokens[$];
      int gsn;
      split(key, tokens);
      gsn = tokens[tokens.size()-1].atoi();
      foreach (skip_first[i]) if (gsn >= skip_first[i] && gsn <= skip_last[i]) return 1;
      return 0;
    endfunction

    function bit trig_skipped(int cycle);
      foreach (trig_skip_first[i]) begin
        if (cycle >= trig_skip_first[i] && cycle <= trig_skip_last[i]) return 1;
      end
      return 0;
    endfunction

    // One segment against its observed results. Counters are read only at the end of the run.
    function void compare(ref string obs_lines[string], ref string rec[$], ref int rec_cycle[$],
                          ref int trig[$], ref string lines[$], input bit final_part);
      string key;
      int seen_trig[$];
      string seen_rec[$];
      // Per-step lines
      foreach (exp_lines[k]) begin
        compared++;
        count(stream_of(k), obs_lines.exists(k) && obs_lines[k] == exp_lines[k]);
        if (!obs_lines.exists(k)) fail($sformatf("%s expected '%s', not seen", k, exp_lines[k]));
        else if (obs_lines[k] != exp_lines[k]) begin
          fail($sformatf("%s expected '%s', seen '%s'", k, exp_lines[k], obs_lines[k]));
        end
      end
      foreach (obs_lines[k]) begin
        if (exp_streams.exists(stream_of(k)) && !exp_lines.exists(k) && !skipped(k))
          fail($sformatf("%s seen '%s', not expected", k, obs_lines[k]));
      end

      // Records in order
      foreach (rec[i]) if (cut < 0 || rec_cycle[i] <= cut) seen_rec.push_back(rec[i]);
      for (int i = 0; i < exp_rec.size() || i < seen_rec.size(); i++) begin
        bit same = 0;
        compared++;
        if (i < seen_rec.size() && i < exp_rec.size()) begin
          bit [63:0] seen;
          bit [63:0] wanted;
          bit [63:0] ignore = rec_ignore.exists(i) ? rec_ignore[i] : '0;
          void'($sscanf(seen_rec[i], "%h", seen));
          void'($sscanf(exp_rec[i], "%h", wanted));
          same = ((seen ^ wanted) & ~ignore) == 0;
        end
        count("REC", same);
        if (i >= seen_rec.size())
          fail($sformatf("REC %0d expected %s, not delivered", i, exp_rec[i]));
        else if (i >= exp_rec.size())
          fail($sformatf("REC %0d seen %s, not expected", i, seen_rec[i]));
        else if (!same)
          fail($sformatf("REC %0d expected %s, seen %s", i, exp_rec[i], norm_hex(seen_rec[i])));
      end

      // Triggers by exact cycle
      foreach (trig[i]) begin
        if (!trig_skipped(trig[i]) && (trigger_cut < 0 || trig[i] <= trigger_cut))
          seen_trig.push_back(trig[i]);
      end
      for (int i = 0; i < exp_trig.size() || i < seen_trig.size(); i++) begin
        compared++;
        count("TRIG", i < seen_trig.size() && i < exp_trig.size() && seen_trig[i] == exp_trig[i]);
        if (i >= seen_trig.size())
          fail($sformatf("TRIG %0d expected at %0d, not seen", i, exp_trig[i]));
        else if (i >= exp_trig.size())
          fail($sformatf("TRIG %0d seen at %0d, not expected", i, seen_trig[i]));
        else if (seen_trig[i] != exp_trig[i])
          fail($sformatf("TRIG %0d expected at %0d, seen at %0d", i, exp_trig[i], seen_trig[i]));
      end

      compare_reads(lines);
      if (!final_part) return;

      // Counters, and sums written as NAME+NAME
      foreach (exp_cnt[name]) begin
        string parts[$];
        longint unsigned total = 0;
        bit all_read = 1;
        if (cnt_ignore.exists(name)) continue;
        split_sum(name, parts);
        if (parts.size() > 1) begin
          foreach (parts[i]) begin
            if (obs_cnt.exists(parts[i])) total += obs_cnt[parts[i]];
            else all_read = 0;
          end
          if (all_read) obs_cnt[name] = total;
        end
        compared++;
        count("CNT", obs_cnt.exists(name) && obs_cnt[name] == exp_cnt[name]);
        if (!obs_cnt.exists(name))
          fail($sformatf("CNT %s expected %0d, not read", name, exp_cnt[name]));
        else if (obs_cnt[name] != exp_cnt[name])
          fail($sformatf("CNT %s expected %0d, read %0d", name, exp_cnt[name], obs_cnt[name]));
      end
      foreach (exp_cnt_low[name]) begin
        bit ok = obs_cnt.exists(name) && obs_cnt[name] >= exp_cnt_low[name] &&
            obs_cnt[name] <= exp_cnt_high[name];
        compared++;
        count("CNT", ok);
        if (!obs_cnt.exists(name))
          fail($sformatf("CNT %s expected %0d to %0d, not read", name, exp_cnt_low[name],
                         exp_cnt_high[name]));
        else if (!ok)
          fail($sformatf("CNT %s expected %0d to %0d, read %0d", name, exp_cnt_low[name],
                         exp_cnt_high[name], obs_cnt[name]));
      end
      if (exp_cnt.size() == 0) fail("expect file holds no counters");
    endfunction

    // Register reads of this pass against the model
    function void compare_reads(ref string lines[$]);
      bit [31:0] seen_value[string];
      bit seen_err[string];
      string tokens[$];
      foreach (lines[i]) begin
        if (lines[i].substr(0, 3) != "APB ") continue;
        split(lines[i], tokens);
        if (tokens.size() != 6 || tokens[2] != "R") continue;
        begin
          string key = $sformatf("%0d %0h", tokens[1].atoi(), tokens[3].atohex());
          seen_value[key] = 32'(tokens[4].atohex());
          seen_err[key] = tokens[5].atoi() != 0;
        end
      end
      foreach (exp_read_err[key]) begin
        bit ok;
        compared++;
        if (!seen_err.exists(key)) begin
          count("READ", 0);
          fail($sformatf("read %s expected, not made", key));
          continue;
        end
        if (exp_read_mask.exists(key)) begin
          ok = seen_err[key] == exp_read_err[key] &&
              ((seen_value[key] ^ exp_read_value[key]) & exp_read_mask[key]) == 0;
          if (!ok)
            fail($sformatf(
                 "read %s expected 0x%08h (mask 0x%08h, PSLVERR %0d), seen 0x%08h (PSLVERR %0d)",
                 key,
                 exp_read_value[key],
                 exp_read_mask[key],
                 exp_read_err[key],
                 seen_value[key],
                 seen_err[key]
                 ));
        end else begin
          ok = !seen_err[key] && seen_value[key] >= exp_read_low[key] &&
              seen_value[key] <= exp_read_high[key];
          if (!ok)
            fail($sformatf(
                 "read %s expected %0d to %0d, seen %0d (PSLVERR %0d)",
                 key,
                 exp_read_low[key],
                 exp_read_high[key],
                 seen_value[key],
                 seen_err[key]
                 ));
        end
        count("READ", ok);
      end
    endfunction
  endclass

endpackage
