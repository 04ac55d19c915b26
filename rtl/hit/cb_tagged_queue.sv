// Queue of payloads tagged with the step whose seal update takes them, oldest entry first.
module cb_tagged_queue
  import cb_pkg::*;
#(
    parameter int Depth = 4,
    parameter int Width = 1,
    parameter bit MergeOr = 1'b0,  // merge by OR, else the new payload replaces the old one
    localparam int EntriesW = $clog2(Depth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push,
    input  logic [   Width-1:0] push_data,
    input  logic [    GsnW-1:0] open_gsn,   // tag of a pushed payload
    input  logic                apply,      // seal update of cond_open
    input  logic [    GsnW-1:0] cond_open,
    output logic                pop,
    output logic                merge,
    output logic [EntriesW-1:0] count,
    output logic [   Width-1:0] head,
    output logic [    GsnW-1:0] head_gsn,
    output logic [   Width-1:0] newest      // valid while count is not zero
);

  logic [   Depth-1:0][Width-1:0] payload;
  logic [   Depth-1:0][ GsnW-1:0] tag;
  logic [   Depth-1:0][Width-1:0] payload_next;
  logic [   Depth-1:0][ GsnW-1:0] tag_next;
  logic [EntriesW-1:0]            count_next;
  logic [EntriesW-1:0]            kept;  // entries left after a pop

  assign merge = (count != '0) && (tag[count-1'b1] == open_gsn);
  assign pop = apply && (count != '0) && (tag[0] == cond_open);
  assign kept = count - EntriesW'(pop);
  assign head = payload[0];
  assign head_gsn = tag[0];
  assign newest = payload[count-1'b1];

  always_comb begin
    payload_next = payload;
    tag_next     = tag;
    count_next   = kept;
    if (pop) begin
      for (int i = 0; i < Depth - 1; i++) begin
        payload_next[i] = payload[i+1];
        tag_next[i]     = tag[i+1];
      end
    end

    // With every entry taken the newest one absorbs the payload and its later tag
    if (push) begin
      if (merge || (kept == EntriesW'(Depth))) begin
        payload_next[kept-1'b1] = MergeOr ? payload_next[kept-1'b1] | push_data : push_data;
        tag_next[kept-1'b1]     = open_gsn;
      end else begin
        payload_next[kept] = push_data;
        tag_next[kept]     = open_gsn;
        count_next         = kept + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload <= '0;
      tag     <= '0;
      count   <= '0;
    end else begin
      payload <= payload_next;
      tag     <= tag_next;
      count   <= count_next;
    end
  end

endmodule
