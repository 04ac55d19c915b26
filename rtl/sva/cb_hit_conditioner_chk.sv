// Assertions on the conditioner's seal sequence, bank swap and flush.
module cb_hit_conditioner_chk
  import cb_pkg::*;
#(
    parameter int ChPerPort  = 64,
    parameter int ClearDepth = 4,
    parameter int ClearCntW  = 3,
    parameter int SetDepth   = 4,
    parameter int SetCntW    = 3
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pop,
    input logic                                sealing,
    input logic                                seal_start,
    input logic                                h1_valid,
    input logic                                h2_valid,
    input logic                                flush_active,
    input logic                                cur_bank,
    input logic [          1:0][ChPerPort-1:0] touched,
    input logic                                tbl_ack,
    input logic                                pick_valid,
    input logic                                pick_seal,
    input logic [     GsnW-1:0]                cond_open,
    input logic [     GsnW-1:0]                open_gsn,
    input logic                                clear_pop,
    input logic                                clear_merge,
    input logic                                clear_waiting,   // at least one clear entry
    input logic [     GsnW-1:0]                clear_head_gsn,
    input logic [ClearCntW-1:0]                clear_count,
    input logic                                clear_in,        // a clear leaves the delay line
    input logic                                set_pop,
    input logic                                set_merge,
    input logic                                set_waiting,
    input logic [     GsnW-1:0]                set_head_gsn,
    input logic [  SetCntW-1:0]                set_count,
    input logic                                smp_valid
);

  int unsigned failures;
  int unsigned limit_merges;  // clears merged at a full queue since reset
  logic        idle;  // no hit, seal or sample in flight, read by the port checker

  assign idle = !h1_valid && !h2_valid && !sealing && !flush_active && !pick_valid && !smp_valid &&
      (touched == '0);

  initial failures = 0;

  logic [ClearCntW-1:0] clear_kept;  // clear entries left after a pop
  assign clear_kept = clear_count - ClearCntW'(clear_pop);

  function automatic logic gsn_before(input logic [GsnW-1:0] a, input logic [GsnW-1:0] b);
    logic [GsnW-1:0] diff;
    diff = a - b;
    return diff[GsnW-1];
  endfunction

  // Masks for the next step are final before its first hit is looked up
  a_no_pop_while_sealing :
  assert property (@(posedge clk) disable iff (!rst_n) sealing |-> !pop)
  else begin
    failures++;
    $error("hit taken during a seal update");
  end

  a_seal_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) seal_start |-> !h1_valid && !h2_valid)
  else begin
    failures++;
    $error("seal started with hits of the step still in the pipeline");
  end

  a_swap_to_empty_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_start |-> !flush_active && touched[!cur_bank] == '0)
  else begin
    failures++;
    $error("bank swap onto a bank that is still flushing");
  end

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |=> !tbl_ack)
  else begin
    failures++;
    $error("table acknowledge longer than one cycle");
  end

  // Every flush ends with its seal token. A reset also ends a flush, and the cycle after a
  // one-cycle reset is no longer disabled, so it is left out.
  a_flush_ends_with_seal :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      flush_active
  ) |-> pick_valid && pick_seal)
  else begin
    failures++;
    $error("flush ended without a seal token");
  end

  // A clear entry is never left behind by the seal updates, and the entry being applied
  // never takes a new clear
  a_clear_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) clear_waiting |-> !gsn_before(
      clear_head_gsn, cond_open
  ))
  else begin
    failures++;
    $error("stuck clear for step %0d left behind at step %0d", clear_head_gsn, cond_open);
  end

  a_clear_tag_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) sealing |-> open_gsn != cond_open)
  else begin
    failures++;
    $error("seal update of the open step %0d", cond_open);
  end

  a_clear_pop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_pop && clear_merge |-> clear_head_gsn != open_gsn)
  else begin
    failures++;
    $error("stuck clear merged into the entry being applied");
  end

  a_clear_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) clear_count <= ClearCntW'(ClearDepth))
  else begin
    failures++;
    $error("%0d stuck clear entries, at most %0d", clear_count, ClearDepth);
  end

  // The settings queue follows the same tag rules
  a_set_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) set_waiting |-> !gsn_before(
      set_head_gsn, cond_open
  ))
  else begin
    failures++;
    $error("masking settings for step %0d left behind at step %0d", set_head_gsn, cond_open);
  end

  a_set_pop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_pop && set_merge |-> set_head_gsn != open_gsn)
  else begin
    failures++;
    $error("masking settings merged into the entry being applied");
  end

  a_set_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) set_count <= SetCntW'(SetDepth))
  else begin
    failures++;
    $error("%0d masking settings entries, at most %0d", set_count, SetDepth);
  end

  // Merges at a full queue, read by the unit testbench
  always_ff @(posedge clk) begin
    if (!rst_n) limit_merges <= 0;
    else if (clear_in && !clear_merge && clear_kept == ClearCntW'(ClearDepth)) begin
      limit_merges <= limit_merges + 1;
    end
  end

endmodule

bind cb_noise_conditioner cb_hit_conditioner_chk #(
    .ChPerPort (ChPerPort),
    .ClearDepth(ClearDepth),
    .ClearCntW (ClearCntW),
    .SetDepth  (SetDepth),
    .SetCntW   (SetCntW)
) u_hit_conditioner_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop           (pop),
    .sealing       (seal_state != SealIdle),
    .seal_start    (seal_start),
    .h1_valid      (h1_valid),
    .h2_valid      (h2_valid),
    .flush_active  (flush_active),
    .cur_bank      (cur_bank),
    .touched       (touched),
    .tbl_ack       (tbl.ack[Port]),
    .pick_valid    (pick_valid),
    .pick_seal     (pick_seal),
    .cond_open     (cond_open),
    .open_gsn      (ing.open_gsn),
    .clear_pop     (clear_pop),
    .clear_merge   (clear_merge),
    .clear_waiting (clear_count != '0),
    .clear_head_gsn(clear_head_gsn),
    .clear_count   (clear_count),
    .clear_in      (clear_in != '0),
    .set_pop       (set_pop),
    .set_merge     (set_merge),
    .set_waiting   (set_count != '0),
    .set_head_gsn  (set_head_gsn),
    .set_count     (set_count),
    .smp_valid     (smp.valid)
);
