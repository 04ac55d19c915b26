    // ========================================================================
    // HIT_READY BOUND
    // ========================================================================
    localparam int ReadyHistory = 24;  // passing hits searched for the step gap k

    // Caps that keep 18 + caps below a period of 72
    task lower_shed_caps();
      apb.set(RegShedInputs, num_channels() / 2 < 30 ? num_channels() / 2 : 30);
      apb.set(RegShedSpikes1, num_cores * core_lanes / 2 < 12 ? num_cores * core_lanes / 2 : 12);
      apb.set(RegShedSpikes2, num_cores * core_lanes / 4 < 6 ? num_cores * core_lanes / 4 : 6);
    endtask

    // GSN of an accepted word that passes the parity, range and timestamp checks, or -1.
    // Windows are taken in start order with the steps the test queued, so no start may be
    // refused and no window may close early.
    function int passing_gsn(int cycle, int port, bit [31:0] word, ref int start[$],
                             ref int tags[$], ref int base[$]);
      int tag = int'(word[30:26]);
      int channel = int'(word[25:18]);
      int stamp = int'(word[17:8]);
      int w = -1;
      if (^word) return -1;
      if (channel >= num_channels() || channel / ch_per_port != port) return -1;
      foreach (start[i]) if (tags[i] == tag && start[i] < cycle && i < win_last.size()) w = i;
      if (w < 0 || stamp > win_last[w]) return -1;
      if (cycle < start[w] + stamp * win_period[w]) return -1;
      return base[w] + stamp;
    endfunction

    // Every run of hit_ready low against T_ready = ChPerPort + 8 + 3 * max(0, k - 2). The step
    // gap k of a run is taken as the largest GSN step between consecutive passing hits among the
    // port's last ReadyHistory before the run, which covers the FIFO and the hit the conditioner
    // took last. Hits older than the port's newest are left out, because ingest rejects them.
    function void check_ready_runs();
      int start[$];
      int tags[$];
      int base[$];
      int hit_gsn[NumPortsFull][$];
      int hit_cycle[NumPortsFull][$];
      int newest[NumPortsFull];
      int longest[NumPortsFull];
      int longest_bound[NumPortsFull];
      int runs[NumPortsFull];
      int over = 0;
      int steps = 0;
      string tokens[$];

      foreach (win_last[w]) begin
        base.push_back(steps);
        steps += win_last[w] + 1;
      end
      for (int p = 0; p < NumPortsFull; p++) begin
        newest[p] = -1;
        longest[p] = 0;
        longest_bound[p] = 0;
        runs[p] = 0;
      end
      foreach (stim_lines[i]) begin
        split(stim_lines[i], tokens);
        if (tokens.size() == 3 && tokens[0] == "WS") begin
          start.push_back(tokens[1].atoi());
          tags.push_back(tokens[2].atoi());
        end else if (tokens.size() == 4 && tokens[0] == "HIT") begin
          int cycle = tokens[1].atoi();
          int port = tokens[2].atoi();
          int gsn = passing_gsn(cycle, port, 32'(tokens[3].atohex()), start, tags, base);
          if (gsn < 0 || gsn < newest[port]) continue;
          newest[port] = gsn;
          hit_gsn[port].push_back(gsn);
          hit_cycle[port].push_back(cycle);
        end
      end
      check(start.size() == win_last.size(), $sformatf(
            "%0d window starts for %0d queued windows", start.size(), win_last.size()));

      foreach (ready_run_port[r]) begin
        int p = ready_run_port[r];
        int first = ready_run_first[r];
        int cycles = ready_run_cycles[r];
        int last_before = -1;
        int low = 0;
        int high = hit_cycle[p].size() - 1;
        int k = 0;
        int bound;

        // Last passing hit accepted before the run
        while (low <= high) begin
          int middle = (low + high) / 2;
          if (hit_cycle[p][middle] < first) begin
            last_before = middle;
            low = middle + 1;
          end else high = middle - 1;
        end
        for (int i = last_before; i > 0 && i > last_before - ReadyHistory; i--) begin
          if (hit_gsn[p][i] - hit_gsn[p][i-1] > k) k = hit_gsn[p][i] - hit_gsn[p][i-1];
        end

        bound = ch_per_port + 8 + 3 * (k > 2 ? k - 2 : 0);
        runs[p]++;
        if (cycles > longest[p]) begin
          longest[p] = cycles;
          longest_bound[p] = bound;
        end
        if (cycles > bound) begin
          over++;
          tb_error($sformatf(
                   "hit_ready[%0d] low for %0d cycles from cycle %0d, above T_ready %0d (k %0d)",
                   p, cycles, first, bound, k));
        end
      end
      for (int p = 0; p < num_ports; p++) begin
        $display("READY port %0d: %0d runs of hit_ready low, longest %0d cycles (T_ready %0d), %0d passing hits",
                 p, runs[p], longest[p], longest_bound[p], hit_gsn[p].size());
      end
      $display("READY %0d runs above T_ready", over);
    endfunction
