// Neuron lanes of one core: accumulate, fire compare, reset, decay and membrane store.
module cb_neuron_core
  import cb_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int LaneW = $clog2(CoreLanes)
) (
    input logic    clk,
    input logic    rst_n,
    cb_cfg_if.unit cfg,
    cb_evbus_if.core bus,
    cb_wgt_if.core wgt,

    // NEURON TABLE
    input  logic              nrn_req,
    input  logic              nrn_we,
    input  logic              nrn_slot,
    input  logic [ LaneW-1:0] nrn_lane,
    input  logic [  ThrW-1:0] nrn_thr,
    input  logic [DecayW-1:0] nrn_decay,
    output logic              nrn_ack,
    output logic [  ThrW-1:0] nrn_rd_thr,
    output logic [DecayW-1:0] nrn_rd_decay,

    // READOUT, cycle after the readout compare
    output logic                           ro_valid,
    output logic [CoreLanes-1:0][MemW-1:0] ro_v,
    output logic [CoreLanes-1:0]           ro_spike,

    output logic parity_error
);

  localparam int RoCore = NumCores / 2;
  localparam bit HostsL2 = Core < RoCore;
  localparam bit HostsRo = Core == RoCore;
  localparam int Slots = (HostsL2 || HostsRo) ? 2 : 1;
  localparam int SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int SumW = AccW + 2;
  localparam int ProdW = 16;
  localparam int GroupLanes = (CoreLanes < 4) ? CoreLanes : 4;
  localparam int Groups = CoreLanes / GroupLanes;

  if (CoreLanes % GroupLanes != 0) begin : g_bad_lanes
    $error("lane count must be a multiple of the select group size");
  end

  typedef struct packed {
    logic            parity;
    logic [MemW-1:0] value;
  } mem_word_t;

  typedef struct packed {
    logic [DecayW-1:0] decay;
    logic [ThrW-1:0]   thr;
  } nrn_param_t;

  function automatic layer_cfg_t select_cfg(input layer_cfg_t l1, input layer_cfg_t l2,
                                            input layer_cfg_t ro, input layer_e layer);
    unique case (layer)
      LayerL2: return l2;
      LayerRo: return ro;
      default: return l1;
    endcase
  endfunction

  function automatic logic hosted(input layer_e layer);
    unique case (layer)
      LayerL1: return 1'b1;
      LayerL2: return HostsL2;
      LayerRo: return HostsRo;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [SlotW-1:0] layer_slot(input layer_e layer);
    return SlotW'(layer != LayerL1 && Slots > 1);
  endfunction

  function automatic layer_e next_layer(input layer_e layer);
    unique case (layer)
      LayerL1: return LayerL2;
      LayerL2: return LayerRo;
      default: return LayerL1;
    endcase
  endfunction

  // One carry-save level, so a sum of three words costs a single carry-propagate adder
  typedef struct packed {
    logic [SumW-1:0] value;
    logic [SumW-1:0] carry;  // already weighted, bit 0 free for a carry-in
  } csa_t;

  function automatic csa_t csa(input logic [SumW-1:0] a, input logic [SumW-1:0] b,
                               input logic [SumW-1:0] c, input logic carry_in);
    csa_t result;
    result.value = a ^ b ^ c;
    result.carry = {
      (a[SumW-2:0] & b[SumW-2:0]) | (a[SumW-2:0] & c[SumW-2:0]) | (b[SumW-2:0] & c[SumW-2:0]),
      carry_in
    };
    return result;
  endfunction

  // ==========================================================================
  // PRODUCT, event cycle t+2
  // ==========================================================================
  // The product is taken on the raw weight. A corrected bit k changes the weight by +-2^k
  // (the sign bit the other way), so the correction is the multiplicand shifted by k, kept
  // in ones' complement with its carry in. Spike weights use 256 as multiplicand, which makes
  // the rounding in the next stage leave w << 6 exact. The multiplier sees only input values,
  // and the spike product is selected behind it as a shift.
  localparam int CorrW = ProdW + 2;
  localparam int MultW = ValW + 1;

  logic [CoreLanes-1:0][ProdW-1:0] prod_q;
  logic [CoreLanes-1:0][CorrW-1:0] corr_q;
  logic [CoreLanes-1:0] corr_neg_q;
  logic [MultW-1:0] multiplicand;
  logic p3_valid_q;
  logic p3_carry_q;

  assign multiplicand = wgt.spike ? MultW'(256) : MultW'(wgt.value);

  always_ff @(posedge clk) begin
    for (int l = 0; l < CoreLanes; l++) begin
      logic signed [ProdW-1:0] product;
      logic [CorrW-1:0] magnitude;
      logic negative;
      product   = $signed(wgt.weight[l]) * $signed({1'b0, wgt.value});
      magnitude = '0;
      for (int k = 0; k < WgtW; k++) begin
        if (wgt.flip[l][k]) magnitude |= CorrW'(multiplicand) << k;
      end
      negative = |(wgt.flip[l] & wgt.weight[l] & 8'h7f) | |(wgt.flip[l] & ~wgt.weight[l] & 8'h80);
      if (wgt.drop[l]) prod_q[l] <= '0;
      else if (wgt.spike) prod_q[l] <= {wgt.weight[l], ValW'(0)};
      else prod_q[l] <= product;
      corr_q[l] <= (wgt.drop[l] || wgt.flip[l] == '0) ? '0 : (negative ? ~magnitude : magnitude);
      corr_neg_q[l] <= ~wgt.drop[l] & (wgt.flip[l] != '0) & negative;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
      p3_carry_q <= 1'b0;
    end else begin
      p3_valid_q <= wgt.valid;
      p3_carry_q <= wgt.carry;
    end
  end

  // ==========================================================================
  // ACCUMULATE, event cycle t+3
  // ==========================================================================
  logic [CoreLanes-1:0][AccW-1:0] acc_q;
  logic [CoreLanes-1:0][AccW-1:0] carry_q;
  logic [CoreLanes-1:0][AccW-1:0] acc_sum;
  logic fire_now;
  layer_e fire_layer;
  layer_e cmp_layer_q;

  // Compares always run layer 1, layer 2, readout, so the layer of the next one is kept here
  // instead of decoded from the bus. The slot selects fan out to every lane and would
  // otherwise wait for the broadcast phase.
  always_ff @(posedge clk) begin
    if (!rst_n) cmp_layer_q <= LayerL1;
    else if (bus.fire_valid) cmp_layer_q <= next_layer(cmp_layer_q);
  end

  assign fire_layer = cmp_layer_q;

  // Every lane group reads with its own copy of the selects derived from the compare layer, so
  // no single flop drives the whole row. The copies are built in the compare section below.
  layer_e cmp_layer_next;
  logic [Groups-1:0][SlotW-1:0] mem_slot_q;  // membrane read slot
  logic [Groups-1:0][SlotW-1:0] param_slot_q;  // parameter read slot
  logic [Groups-1:0] rec_sel_q;  // recurrent carry joins the compare
  logic [Groups-1:0] thr_own_q;  // per-neuron threshold
  logic [Groups-1:0] decay_own_q;  // per-neuron decay
  logic [Groups-1:0] zero_q;  // reset to zero

  assign cmp_layer_next = bus.fire_valid ? next_layer(cmp_layer_q) : cmp_layer_q;

  assign fire_now = bus.fire_valid & hosted(fire_layer);

  // Contribution round_half_even((product + correction) / 4). Only the two low bits are added
  // ahead of the accumulator. The accumulator, product and correction meet in one carry-save
  // level, the low carry takes its free bit and the rounding enters as the adder's carry-in.
  // Accumulator and recurrent carry never take the same event, so they share the adder.
  always_comb begin
    for (int l = 0; l < CoreLanes; l++) begin
      logic [2:0] low;
      logic quotient_lsb;
      logic round_up;
      logic [SumW-1:0] base;
      csa_t partial;
      logic [AccW:0] sum_bits;
      logic [AccW:0] carry_bits;
      low = {1'b0, prod_q[l][1:0]} + {1'b0, corr_q[l][1:0]} + {2'b0, corr_neg_q[l]};
      quotient_lsb = prod_q[l][2] ^ corr_q[l][2] ^ low[2];
      round_up = low[1] & (low[0] | quotient_lsb);
      base = SumW'((HostsL2 && p3_carry_q) ? carry_q[l] : acc_q[l]);
      partial = csa(base, SumW'($signed(prod_q[l][ProdW-1:2])),
                    SumW'($signed(corr_q[l][CorrW-1:2])), low[2]);
      sum_bits = {partial.value[AccW-1:0], 1'b1};
      carry_bits = {partial.carry[AccW-1:0], round_up};
      acc_sum[l] = AccW'((sum_bits + carry_bits) >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q   <= '0;
      carry_q <= '0;
    end else begin
      for (int l = 0; l < CoreLanes; l++) begin
        if (fire_now) acc_q[l] <= '0;
        else if (p3_valid_q && !p3_carry_q) begin
          acc_q[l] <= acc_sum[l];
        end
        if (HostsL2) begin
          if (fire_now && fire_layer == LayerL2) carry_q[l] <= '0;
          else if (p3_valid_q && p3_carry_q) begin
            carry_q[l] <= acc_sum[l];
          end
        end
      end
    end
  end

  // ==========================================================================
  // MEMBRANE AND PARAMETER STORE
  // ==========================================================================
  mem_word_t [CoreLanes-1:0] mem_rd_row;
  mem_word_t [CoreLanes-1:0] mem_wr_row;
  logic mem_wr_en;
  logic [SlotW-1:0] mem_wr_slot;
  logic [SlotW-1:0] init_slot_q;
  logic init_q;
  logic wb_valid;
  layer_e wb_layer;
  logic [CoreLanes-1:0][MemW-1:0] wb_row;

  // The init level reaches every unit, so it is registered here before it fans out to the
  // write port. Clearing runs one cycle behind the init window, long before the first compare.
  always_ff @(posedge clk) begin
    if (!rst_n) init_q <= 1'b0;
    else init_q <= cfg.init_busy;
  end

  always_comb begin
    for (int l = 0; l < CoreLanes; l++) begin
      mem_wr_row[l].value  = init_q ? '0 : wb_row[l];
      mem_wr_row[l].parity = init_q ? 1'b0 : ^wb_row[l];
    end
  end

  assign mem_wr_en   = init_q | wb_valid;
  assign mem_wr_slot = init_q ? init_slot_q : layer_slot(wb_layer);

  // Init clears every row, one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) init_slot_q <= '0;
    else if (init_q) init_slot_q <= (Slots > 1) ? ~init_slot_q : '0;
  end

  for (genvar g = 0; g < Groups; g++) begin : g_membrane
    cb_ram_ff #(
        .Depth(Slots),
        .Width(GroupLanes * $bits(mem_word_t))
    ) u_membrane (
        .clk    (clk),
        .wr_en  (mem_wr_en),
        .wr_addr(mem_wr_slot),
        .wr_data(mem_wr_row[g*GroupLanes+:GroupLanes]),
        .rd_addr(mem_slot_q[g]),
        .rd_data(mem_rd_row[g*GroupLanes+:GroupLanes])
    );
  end

  nrn_param_t [CoreLanes-1:0] param_row;
  nrn_param_t [CoreLanes-1:0] param_wr_row;
  logic nrn_go;
  logic tbl_own_q;
  logic [SlotW-1:0] tbl_slot_q;
  logic f1_valid_q;
  layer_e f1_layer_q;

  // Table accesses arrive only while paused and yield to the compare and reset stages. An
  // accepted access owns the store in the following cycle. The read slot of each lane group is
  // a register that follows the access or the next compare layer, so neither the table decode
  // nor the bus reaches the lane datapath.
  assign nrn_go = nrn_req & ~tbl_own_q & ~nrn_ack & ~fire_now & ~f1_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_own_q  <= 1'b0;
      tbl_slot_q <= '0;
    end else begin
      tbl_own_q <= nrn_go;
      if (nrn_go) tbl_slot_q <= SlotW'(nrn_slot);
    end
  end

  always_comb begin
    param_wr_row = param_row;
    param_wr_row[nrn_lane].thr = nrn_thr;
    param_wr_row[nrn_lane].decay = nrn_decay;
  end

  for (genvar g = 0; g < Groups; g++) begin : g_params
    cb_ram_ff #(
        .Depth(Slots),
        .Width(GroupLanes * $bits(nrn_param_t))
    ) u_params (
        .clk    (clk),
        .wr_en  (tbl_own_q & nrn_we),
        .wr_addr(tbl_slot_q),
        .wr_data(param_wr_row[g*GroupLanes+:GroupLanes]),
        .rd_addr(param_slot_q[g]),
        .rd_data(param_row[g*GroupLanes+:GroupLanes])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) nrn_ack <= 1'b0;
    else nrn_ack <= tbl_own_q;
  end

  always_ff @(posedge clk) begin
    if (tbl_own_q) begin
      nrn_rd_thr   <= param_row[nrn_lane].thr;
      nrn_rd_decay <= param_row[nrn_lane].decay;
    end
  end

  // ==========================================================================
  // FIRE COMPARE
  // ==========================================================================
  // The bus holds the step's parameter set for the whole step and the layer of the next
  // compare is known from the last one, so the fields of the next compare are selected one
  // cycle ahead. Neither the set select nor the layer select reaches the lane datapath, and
  // the reset stage takes its copy at the compare.
  layer_cfg_t next_cfg;
  // The per-neuron flags are read from their group copies instead.
  /* verilator lint_off UNUSEDSIGNAL */
  layer_cfg_t fire_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic count_mode_q;
  logic [CoreLanes-1:0] fire_spike;
  logic [CoreLanes-1:0][MemW-1:0] fire_v;
  logic [CoreLanes-1:0][ThrW-1:0] fire_thr;
  logic [CoreLanes-1:0][DecayW-1:0] fire_beta;
  logic [CoreLanes-1:0] lane_parity_error;

  assign next_cfg = select_cfg(
      cfg.pq[bus.fire_pq].l1, cfg.pq[bus.fire_pq].l2, cfg.pq[bus.fire_pq].ro, cmp_layer_q
  );

  always_ff @(posedge clk) begin
    fire_cfg_q   <= next_cfg;
    count_mode_q <= cmp_layer_q != LayerRo || cfg.pq[bus.fire_pq].ro_spike_mode;
  end

  // Select copies. Synthesis merges flops with equal inputs, so every group has its own block
  // marked keep, which the frontend passes on to the flops.
  for (genvar g = 0; g < Groups; g++) begin : g_select
    logic [SlotW-1:0] mem_slot_copy_q;
    logic [SlotW-1:0] param_slot_copy_q;
    logic rec_sel_copy_q;
    logic thr_own_copy_q;
    logic decay_own_copy_q;
    logic zero_copy_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mem_slot_copy_q   <= layer_slot(LayerL1);
        param_slot_copy_q <= layer_slot(LayerL1);
        rec_sel_copy_q    <= 1'b0;
      end else begin
        mem_slot_copy_q   <= layer_slot(cmp_layer_next);
        param_slot_copy_q <= nrn_go ? SlotW'(nrn_slot) : layer_slot(cmp_layer_next);
        rec_sel_copy_q    <= HostsL2 && cmp_layer_next == LayerL2;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      thr_own_copy_q   <= next_cfg.per_neuron_thr;
      decay_own_copy_q <= next_cfg.per_neuron_decay;
      zero_copy_q      <= fire_cfg_q.reset_zero;
    end

    assign mem_slot_q[g]   = mem_slot_copy_q;
    assign param_slot_q[g] = param_slot_copy_q;
    assign rec_sel_q[g]    = rec_sel_copy_q;
    assign thr_own_q[g]    = thr_own_copy_q;
    assign decay_own_q[g]  = decay_own_copy_q;
    assign zero_q[g]       = zero_copy_q;
  end

  // The spike test takes the sign of the unsaturated sum minus the threshold, which agrees
  // with sat16(sum) >= thr because thresholds are positive and below the saturation limit.
  // The margin is formed from the operands, not from the sum, so both are single additions.
  always_comb begin
    for (int l = 0; l < CoreLanes; l++) begin
      logic signed [SumW-1:0] membrane;
      logic signed [SumW-1:0] accumulated;
      logic signed [SumW-1:0] recurrent;
      logic signed [SumW-1:0] sum;
      logic signed [SumW-1:0] margin;
      logic [ThrW-1:0] thr;
      csa_t operands;
      csa_t with_thr;
      thr = thr_own_q[l/GroupLanes] ? param_row[l].thr : fire_cfg_q.thr;
      membrane = SumW'($signed(mem_rd_row[l].value));
      accumulated = SumW'($signed(acc_q[l]));
      recurrent = rec_sel_q[l/GroupLanes] ? SumW'($signed(carry_q[l])) : '0;
      operands = csa(membrane, accumulated, recurrent, 1'b0);
      with_thr = csa(operands.value, operands.carry, ~SumW'(thr), 1'b1);
      sum = operands.value + operands.carry;
      margin = with_thr.value + with_thr.carry;
      fire_v[l] = sat16(sum);
      fire_spike[l] = count_mode_q & ~margin[SumW-1];
      fire_thr[l] = thr;
      fire_beta[l] = decay_own_q[l/GroupLanes] ? param_row[l].decay : fire_cfg_q.decay;
      lane_parity_error[l] = ^mem_rd_row[l];
    end
  end

  logic [CoreLanes-1:0][MemW-1:0] v_q;
  logic [CoreLanes-1:0] spike_q;
  logic [CoreLanes-1:0] spk_q;
  logic [CoreLanes-1:0][ThrW-1:0] thr_q;
  logic [CoreLanes-1:0][DecayW-1:0] beta_q;
  logic if_mode_q;
  logic f1_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_q   <= 1'b0;
      f1_layer_q   <= LayerL1;
      f1_last_q    <= 1'b0;
      spk_q        <= '0;
      ro_valid     <= 1'b0;
      parity_error <= 1'b0;
    end else begin
      f1_valid_q   <= fire_now;
      ro_valid     <= fire_now & (fire_layer == LayerRo);
      parity_error <= fire_now & |lane_parity_error;
      if (fire_now) begin
        f1_layer_q <= fire_layer;
        f1_last_q  <= bus.fire_last;
      end
      if (bus.fire_valid) spk_q <= fire_now ? fire_spike : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_now) begin
      v_q       <= fire_v;
      spike_q   <= fire_spike;
      if_mode_q <= fire_cfg_q.if_mode;
    end
  end

  // The reset stage reads only in the cycle after a compare, so its parameters are taken in
  // every cycle and need no enable from the bus.
  always_ff @(posedge clk) begin
    thr_q  <= fire_thr;
    beta_q <= fire_beta;
  end

  assign bus.spk_bits[Core] = spk_q;
  assign ro_v = v_q;
  assign ro_spike = spike_q;

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic [CoreLanes-1:0][  MemW-1:0] reset_v;
  logic [CoreLanes-1:0][DecayW-1:0] reset_beta;

  always_comb begin
    for (int l = 0; l < CoreLanes; l++) begin
      if (!spike_q[l]) reset_v[l] = v_q[l];
      else if (zero_q[l/GroupLanes]) reset_v[l] = '0;
      else reset_v[l] = sat16(SumW'($signed(v_q[l])) - SumW'(thr_q[l]));
      reset_beta[l] = beta_q[l];
    end
  end

  // ==========================================================================
  // DECAY AND WRITE-BACK
  // ==========================================================================
  cb_decay_unit #(
      .CoreLanes(CoreLanes)
  ) u_decay (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (f1_valid_q),
      .layer     (f1_layer_q),
      .if_mode   (if_mode_q),
      .last      (f1_last_q),
      .value     (reset_v),
      .beta      (reset_beta),
      .done      (wb_valid),
      .done_layer(wb_layer),
      .result    (wb_row)
  );

endmodule
