// Assertions on the weight pipeline, macro sharing, errors, scrub write-back, carry and membranes.
module cb_core_chk
  import cb_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumCores = NumCoresFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull,
    parameter int Target = 0,
    parameter int Groups = 4,
    parameter int Lanes = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    paused,
    input logic                    tbl_req,
    input logic                    tbl_we,
    input logic   [NumTargets-1:0] tbl_ack,
    input logic                    fire_valid,
    input phase_e                  fire_phase,
    input logic                    fire_last,
    input logic                    dp_access,
    input logic                    tbl_access,
    input logic                    tbl_write,
    input logic                    scrub_access,
    input logic                    scrub_write,
    input logic                    scrub_busy,
    input logic   [     SynAw-1:0] scrub_row,
    input logic                    scrub_sec,
    input logic                    scrub_ded,
    input logic   [     SynAw-1:0] tbl_row,
    input logic                    wgt_valid,
    input logic                    acc_valid,
    input logic                    fire_hosted,
    input logic                    wb_valid,
    input logic                    carry_zero,
    input layer_e                  cmp_layer,
    input logic                    tbl_own,
    input logic                    tbl_slot,
    input logic   [    Groups-1:0] mem_slot,
    input logic   [    Groups-1:0] param_slot,
    input logic   [    Groups-1:0] rec_sel,
    input logic [             1:0] sec,
    input logic [             1:0] ded,
    input logic                    parity,
    input logic   [Lanes*17-1:0]   mem_rd_row,
    input logic                    mem_wr_en,
    input logic                    mem_wr_slot,
    input logic                    init
);

  localparam bit HostsL2 = Core < NumCores / 2;
  localparam bit TwoSlots = Core <= NumCores / 2;
  localparam int CompareGap = 5;  // decay unit and reset stage are free again after five cycles

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // WEIGHT PIPELINE
  // ==========================================================================
  a_read_to_weight :
  assert property (dp_access |-> ##2 wgt_valid);
  a_weight_from_read :
  assert property (wgt_valid |-> $past(dp_access, 2));
  a_weight_to_acc :
  assert property (wgt_valid |=> acc_valid);
  a_acc_not_at_compare :
  assert property (fire_hosted |-> !acc_valid);
  a_fire_to_writeback :
  assert property (fire_hosted |-> ##7 wb_valid);
  a_writeback_from_fire :
  assert property (wb_valid |-> $past(fire_hosted, 7));
  a_compare_gap :
  assert property (fire_valid |=> !fire_valid [* CompareGap - 1]);

  // The core keeps the compare layer itself and never decodes it from the bus
  a_compare_layer :
  assert property (fire_valid |-> (fire_phase == PhaseL1 && cmp_layer == LayerL1) ||
                                  (fire_phase == PhaseL2 && cmp_layer == LayerL2) ||
                                  (fire_phase == PhaseRo && cmp_layer == LayerRo));

  // ==========================================================================
  // ERROR PULSES
  // ==========================================================================
  // The interrupt set cycles are counted from these pulses, which must follow the weight read
  // by exactly three cycles and the compare by one
  a_sec_from_read :
  assert property (|sec |-> $past(dp_access, 3));
  a_ded_from_read :
  assert property (|ded |-> $past(dp_access, 3));
  a_sec_ded_one_per_half :
  assert property (!(|(sec & ded)));
  a_parity_from_compare :
  assert property (parity |-> $past(fire_hosted));

  // ==========================================================================
  // MACRO SHARING
  // ==========================================================================
  a_scrub_exclusive :
  assert property (scrub_access |-> !dp_access && !tbl_access);
  a_tbl_exclusive :
  assert property (tbl_access |-> !dp_access);
  a_load_while_paused :
  assert property (tbl_write |-> paused);

  // ==========================================================================
  // TABLE HANDSHAKE
  // ==========================================================================
  a_ack_with_req :
  assert property (tbl_ack[Target] |-> tbl_req);
  a_ack_pulse :
  assert property (tbl_ack[Target] |=> !tbl_ack[Target]);
  a_write_needs_pause :
  assert property (tbl_ack[Target] && tbl_we |-> paused);
  // A neuron command owns the parameter store from the cycle after its acceptance. With the
  // slot copies below, this leaves a compare the store and the slot select of its layer.
  a_table_not_at_compare :
  assert property (tbl_own |-> !fire_valid);

  // ==========================================================================
  // SCRUB WRITE-BACK CANCEL
  // ==========================================================================
  logic cancelled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cancelled_q <= 1'b0;
    else if (!scrub_busy) cancelled_q <= 1'b0;
    else if (tbl_write && tbl_row == scrub_row) cancelled_q <= 1'b1;
  end

  a_cancelled_no_writeback :
  assert property (scrub_write |-> !cancelled_q);
  a_writeback_while_busy :
  assert property (scrub_write |-> scrub_busy);

  // ==========================================================================
  // SCRUB EVENTS
  // ==========================================================================
  // The IRQ_STATUS set cycles of the scrubber count from these pulses: DED three cycles after
  // the row's read, SEC one cycle after its write-back
  logic scrub_read;
  logic scrub_loaded_q;

  assign scrub_read = scrub_access & !scrub_write;

  always_ff @(posedge clk) begin
    if (!rst_n || scrub_read) scrub_loaded_q <= 1'b0;
    else if (scrub_busy && tbl_write && tbl_row == scrub_row) scrub_loaded_q <= 1'b1;
  end

  a_scrub_ded_from_read :
  assert property (scrub_ded |-> $past(scrub_read, 3));
  a_scrub_sec_from_writeback :
  assert property (scrub_sec |-> $past(scrub_write));
  a_scrub_writeback_counted :
  assert property (scrub_write |=> scrub_sec);
  a_scrub_ded_not_loaded :
  assert property (scrub_ded |-> !$past(scrub_loaded_q) &&
                                 !$past(tbl_write && tbl_row == scrub_row));

  // ==========================================================================
  // RECURRENT CARRY
  // ==========================================================================
  // Set by the window's last readout compare, cleared by the next layer 2 compare.
  logic window_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) window_first_q <= 1'b1;
    else if (fire_valid && fire_phase == PhaseRo && fire_last) window_first_q <= 1'b1;
    else if (fire_valid && fire_phase == PhaseL2) window_first_q <= 1'b0;
  end

  a_carry_zero_first :
  assert property (fire_valid && fire_phase == PhaseL2 && window_first_q |-> carry_zero);

  if (!HostsL2) begin : g_no_carry
    a_carry_unused :
    assert property (carry_zero);
  end

  // ==========================================================================
  // SELECT COPIES
  // ==========================================================================
  // Every lane group reads with its own copy of the selects derived from the compare layer
  logic layer_slot;

  assign layer_slot = TwoSlots && cmp_layer != LayerL1;

  a_membrane_slot_copies :
  assert property (mem_slot == {Groups{layer_slot}});
  a_param_slot_copies :
  assert property (param_slot == {Groups{tbl_own ? tbl_slot : layer_slot}});
  a_recurrent_copies :
  assert property (rec_sel == {Groups{HostsL2 && cmp_layer == LayerL2}});

  // ==========================================================================
  // MEMBRANE ROWS
  // ==========================================================================
  // One parity error per compare that reads at least one odd word, and a write-back only into
  // the row of the layer compared seven cycles before
  logic odd_word;

  always_comb begin
    odd_word = 1'b0;
    for (int l = 0; l < Lanes; l++) odd_word |= ^mem_rd_row[17*l+:17];
  end

  a_parity_exact :
  assert property (parity == $past(fire_hosted && odd_word));
  a_writeback_row :
  assert property (mem_wr_en && !init |-> mem_wr_slot == $past(layer_slot, 7));

endmodule

// The weight pipeline and macro sharing are observed inside the synapse memory and the
// neuron core, so the checker reaches into both instances of the slice.
bind cb_core_slice cb_core_chk #(
    .Core      (Core),
    .NumCores  (NumCores),
    .NumTargets(NumTargets),
    .Target    (Target),
    .Groups    ((CoreLanes < 4) ? 1 : CoreLanes / 4),
    .Lanes     (CoreLanes)
) u_core_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .paused      (cfg.paused),
    .tbl_req     (tbl.req),
    .tbl_we      (tbl.we),
    .tbl_ack     (tbl.ack),
    .fire_valid  (bus.fire_valid),
    .fire_phase  (bus.fire_phase),
    .fire_last   (bus.fire_last),
    .dp_access   (u_syn.dp_req),
    .tbl_access  (u_syn.tbl_access),
    .tbl_write   (u_syn.tbl_access & u_syn.tbl_we),
    .scrub_access(u_syn.scrub_grant),
    .scrub_write (u_syn.scrub_grant & u_syn.scrub_wr_req),
    .scrub_busy  (u_syn.scrub_busy),
    .scrub_row   (SynAw'(u_syn.scrub_row)),
    .scrub_sec   (u_syn.scrub_sec),
    .scrub_ded   (u_syn.scrub_ded),
    .tbl_row     (u_syn.tbl_row),
    .wgt_valid   (wgt.valid),
    .acc_valid   (u_neuron.p3_valid_q),
    .fire_hosted (u_neuron.fire_now),
    .wb_valid    (u_neuron.wb_valid & ~cfg.init_busy),
    .carry_zero  (u_neuron.carry_q == '0),
    .cmp_layer   (u_neuron.cmp_layer_q),
    .tbl_own     (u_neuron.tbl_own_q),
    .tbl_slot    (u_neuron.tbl_slot_q),
    .mem_slot    (u_neuron.mem_slot_q),
    .param_slot  (u_neuron.param_slot_q),
    .rec_sel     (u_neuron.rec_sel_q),
    .sec         (stat.sec[Core]),
    .ded         (stat.ded[Core]),
    .parity      (stat.parity[Core]),
    .mem_rd_row  (u_neuron.mem_rd_row),
    .mem_wr_en   (u_neuron.mem_wr_en),
    .mem_wr_slot (1'(u_neuron.mem_wr_slot)),
    .init        (u_neuron.init_q)
);
