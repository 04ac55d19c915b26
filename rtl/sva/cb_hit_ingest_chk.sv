// Assertions on the ingest FIFO, the open step and the stream towards the conditioner.
module cb_hit_ingest_chk
  import cb_pkg::*;
#(
    parameter int FifoDepth = 8,
    parameter int FifoCntW  = 4,
    parameter int ChLocalW  = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic [FifoCntW-1:0] count,
    input logic                push,
    input logic                pop,
    input logic [    GsnW-1:0] open_gsn,
    input logic [    GsnW-1:0] open_next,
    input logic                ing_valid,
    input logic [    GsnW-1:0] ing_gsn,
    input logic [ChLocalW-1:0] ing_channel,
    input logic [    AmpW-1:0] ing_amp,
    input logic                s1_valid,
    input logic                s2_valid
);

  int unsigned failures;
  logic        idle;  // no hit in the pipeline or the FIFO, read by the port checker

  assign idle = !s1_valid && !s2_valid && (count == '0);

  initial failures = 0;

  function automatic logic gsn_before(input logic [GsnW-1:0] a, input logic [GsnW-1:0] b);
    logic [GsnW-1:0] diff;
    diff = a - b;
    return diff[GsnW-1];
  endfunction

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !pop |-> count < FifoCntW'(FifoDepth))
  else begin
    failures++;
    $error("ingest FIFO overflow");
  end

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else begin
    failures++;
    $error("ingest FIFO underflow");
  end

  a_open_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !gsn_before(open_next, open_gsn))
  else begin
    failures++;
    $error("open step moved back from %0d to %0d", open_gsn, open_next);
  end

  a_head_not_after_open :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid |-> !gsn_before(open_gsn, ing_gsn))
  else begin
    failures++;
    $error("queued hit of step %0d after open step %0d", ing_gsn, open_gsn);
  end

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid && !pop |=> ing_valid && $stable(
      {ing_gsn, ing_channel, ing_amp}
  ))
  else begin
    failures++;
    $error("ingest head changed while stalled");
  end

endmodule

bind cb_hit_ingest cb_hit_ingest_chk #(
    .FifoDepth(FifoDepth),
    .FifoCntW (FifoCntW),
    .ChLocalW (ChLocalW)
) u_hit_ingest_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .count      (count),
    .push       (pass),
    .pop        (pop),
    .open_gsn   (open_gsn),
    .open_next  (open_next),
    .ing_valid  (ing.valid),
    .ing_gsn    (ing.gsn),
    .ing_channel(ing.channel),
    .ing_amp    (ing.amp),
    .s1_valid   (s1_valid),
    .s2_valid   (s2_valid)
);
