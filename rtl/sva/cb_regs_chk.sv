// Assertions on the APB port, the parameter queue, table access and the init window.
module cb_regs_chk
  import cb_pkg::*;
#(
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic        pslverr,
    input logic        apb_waiting,

    // PARAMETER QUEUE
    input logic               ws_accept,
    input logic               ws_refuse,
    input logic               ws_pq_full,
    input logic               commit_pending,
    input logic               rec_done,
    input logic [    PqW-1:0] rec_pq_idx,
    input logic [PqDepth-1:0] pq_valid,
    input logic [PqDepth-1:0] pq_idle,
    input logic [    PqW-1:0] pq_newest,

    // TABLE ACCESS
    input logic                  paused,
    input logic                  tbl_req,
    input logic [NumTargets-1:0] tbl_ack,
    input logic                  tbl_busy,

    // INIT
    input logic init_busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // APB PROTOCOL
  // ==========================================================================
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  a_enable_with_select :
  assert property (penable |-> psel);

  a_access_stable :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && (!pwrite || $stable(
      pwdata
  )));

  a_setup_to_access_stable :
  assert property (psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ));

  a_access_ends :
  assert property (psel && penable && pready |=> !penable);

  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_write_no_wait :
  assert property (psel && !penable && pwrite |=> pready || apb_waiting);

  a_read_one_wait :
  assert property (psel && !penable && !pwrite |=> !pready ##1 pready);

  // Checked without the disable, because reset is exactly where it matters
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);

  // ==========================================================================
  // PARAMETER QUEUE
  // ==========================================================================
  a_accept_or_refuse :
  assert property (!(ws_accept && ws_refuse));

  a_no_accept_when_full :
  assert property (ws_accept |-> !ws_pq_full);

  a_full_means_four :
  assert property (ws_pq_full == (commit_pending && &pq_valid));

  a_newest_allocated :
  assert property (|pq_valid |-> pq_valid[pq_newest]);

  a_record_has_entry :
  assert property (rec_done |-> pq_valid[rec_pq_idx] && !pq_idle[rec_pq_idx]);

  for (genvar i = 0; i < PqDepth; i++) begin : g_entry
    a_free_not_newest :
    assert property (pq_valid[i] ##1 !pq_valid[i] |-> pq_newest != PqW'(i));

    a_free_not_in_use :
    assert property (pq_valid[i] ##1 !pq_valid[i] |-> pq_idle[i]);

    a_idle_unallocated :
    assert property (!pq_valid[i] |-> pq_idle[i]);
  end

  // ==========================================================================
  // TABLE ACCESS
  // ==========================================================================
  a_table_only_paused :
  assert property (tbl_req |-> paused);

  a_table_req_held :
  assert property (tbl_req && !(|tbl_ack) |=> tbl_req);

  a_table_req_drops :
  assert property (tbl_req && |tbl_ack |=> !tbl_req);

  a_table_ack_with_req :
  assert property (|tbl_ack |-> tbl_req);

  a_table_one_ack :
  assert property ($onehot0(tbl_ack));

  a_table_inside_access :
  assert property (tbl_busy |-> apb_waiting);

  // ==========================================================================
  // INIT WINDOW
  // ==========================================================================
  logic [$clog2(InitCycles):0] cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cycles_q <= '0;
    else if (cycles_q <= ($clog2(InitCycles) + 1)'(InitCycles)) cycles_q <= cycles_q + 1'b1;
  end

  a_init_length :
  assert property (init_busy == (cycles_q < ($clog2(InitCycles) + 1)'(InitCycles)));

endmodule

bind cb_regs cb_regs_chk #(
    .NumTargets(NumTargets)
) u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .paddr         (apb.paddr),
    .pwdata        (apb.pwdata),
    .pstrb         (apb.pstrb),
    .pprot         (apb.pprot),
    .pready        (apb.pready),
    .pslverr       (apb.pslverr),
    .apb_waiting   (apb_waiting),
    .ws_accept     (cfg.ws_accept),
    .ws_refuse     (cfg.ws_refuse),
    .ws_pq_full    (cfg.ws_pq_full),
    .commit_pending(commit_pending),
    .rec_done      (cfg.rec_done),
    .rec_pq_idx    (cfg.rec_pq_idx),
    .pq_valid      (pq_valid),
    .pq_idle       (pq_idle),
    .pq_newest     (pq_newest),
    .paused        (paused),
    .tbl_req       (tbl.req),
    .tbl_ack       (tbl.ack),
    .tbl_busy      (tbl_busy),
    .init_busy     (init_busy)
);
