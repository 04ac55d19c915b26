// Issue-cycle computation, pending-trigger queue and the trigger pin.
module cb_trigger_queue
  import cb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [   TimeW-1:0] now,
    input  logic                dec_valid,
    input  logic                dec_trigger,
    input  logic [   TimeW-1:0] dec_t_end,
    input  logic [TrigLatW-1:0] dec_latency,
    output logic                outcome_valid,    // in the arrival cycle
    output logic                outcome_issued,
    output logic                outcome_late,
    output logic                outcome_dropped,
    output logic                trigger,
    output logic                trigger_late
);

  localparam int FillW = $clog2(TrigQueueDepth + 1);
  localparam int PtrW = $clog2(TrigQueueDepth);
  localparam int EntryW = TimeW + 1;
  localparam logic [FillW-1:0] Full = FillW'(TrigQueueDepth);
  localparam logic [PtrW-1:0] LastEntry = PtrW'(TrigQueueDepth - 1);

  typedef struct packed {
    logic [TimeW-1:0] issue;
    logic             late;
  } entry_t;

  // Times are compared by the sign of their difference, so the counter may wrap while triggers
  // are pending.
  function automatic logic positive(input logic [TimeW-1:0] difference);
    return !difference[TimeW-1] && difference != '0;
  endfunction

  // ==========================================================================
  // CANDIDATE COMPARES
  // ==========================================================================
  logic [FillW-1:0] pending_q;  // accepted and not yet on the pin
  logic [TimeW-1:0] next_free_q;  // one past the last issue cycle
  logic             pin_q;
  logic             pin_late_q;

  // The candidates are compared in the cycle of the decision output so that stage 2 only
  // selects. The next free cycle cannot change in between because decisions are at least a
  // step apart.
  logic [TimeW-1:0] due;
  logic [TimeW-1:0] arrival;
  logic [TimeW-1:0] due_minus_arrival;
  logic [TimeW-1:0] free_minus_arrival;
  logic [TimeW-1:0] free_minus_due;

  logic [TimeW-1:0] arrival_q;

  // Arrival is two cycles after the decision output. It is taken from the timer one cycle
  // early, which keeps the timer input off the compares, and holds from the second cycle after
  // reset on, before any decision output.
  always_ff @(posedge clk) begin
    if (!rst_n) arrival_q <= '0;
    else arrival_q <= now + TimeW'(TrigPath);
  end

  assign due = dec_t_end + TimeW'(dec_latency);
  assign arrival = arrival_q;
  assign due_minus_arrival = dec_t_end + TimeW'(dec_latency) - arrival_q;
  assign free_minus_arrival = next_free_q - arrival_q;
  assign free_minus_due = next_free_q - dec_t_end - TimeW'(dec_latency);

  logic             s2_valid;
  logic             s2_trigger;
  logic             s2_no_latency;
  logic [TimeW-1:0] s2_due;
  logic [TimeW-1:0] s2_arrival;
  logic [TimeW-1:0] s2_due_next;
  logic [TimeW-1:0] s2_arrival_next;
  logic             s2_due_after_arrival;
  logic             s2_arrival_after_due;
  logic             s2_free_after_arrival;
  logic             s2_free_after_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid              <= 1'b0;
      s2_trigger            <= 1'b0;
      s2_no_latency         <= 1'b0;
      s2_due                <= '0;
      s2_arrival            <= '0;
      s2_due_next           <= '0;
      s2_arrival_next       <= '0;
      s2_due_after_arrival  <= 1'b0;
      s2_arrival_after_due  <= 1'b0;
      s2_free_after_arrival <= 1'b0;
      s2_free_after_due     <= 1'b0;
    end else begin
      s2_valid <= dec_valid;
      if (dec_valid) begin
        s2_trigger            <= dec_trigger;
        s2_no_latency         <= dec_latency == '0;
        s2_due                <= due;
        s2_arrival            <= arrival;
        s2_due_next           <= dec_t_end + TimeW'(dec_latency) + 1'b1;
        s2_arrival_next       <= arrival_q + 1'b1;
        s2_due_after_arrival  <= positive(due_minus_arrival);
        s2_arrival_after_due  <= due_minus_arrival[TimeW-1];
        s2_free_after_arrival <= positive(free_minus_arrival);
        s2_free_after_due     <= positive(free_minus_due);
      end
    end
  end

  // ==========================================================================
  // STAGE 2, ISSUE CYCLE, IN THE CYCLE BEFORE ARRIVAL
  // ==========================================================================
  logic             queue_busy;
  logic             due_wins;
  logic             free_wins;
  logic [TimeW-1:0] issue;
  logic [TimeW-1:0] issue_next;
  logic             late;
  logic             accept;
  logic             drop;
  logic             immediate;

  // Entries issuing before arrival no longer count, and once none is left the previous issue
  // cycle cannot be later than arrival. Within the specified parameter limits no more than
  // TrigQueueDepth triggers are ever pending, so the drop only guards against a broken bound.
  assign queue_busy = (pending_q - FillW'(pin_q)) != '0;
  assign drop = s2_valid && s2_trigger && (pending_q - FillW'(pin_q)) == Full;
  assign accept = s2_valid && s2_trigger && !drop;

  assign due_wins = !s2_no_latency && s2_due_after_arrival && !(queue_busy && s2_free_after_due);
  assign free_wins = queue_busy && s2_free_after_arrival && !due_wins;
  assign late = !s2_no_latency && (s2_arrival_after_due || (queue_busy && s2_free_after_due));

  always_comb begin
    issue      = s2_arrival;
    issue_next = s2_arrival_next;
    if (due_wins) begin
      issue      = s2_due;
      issue_next = s2_due_next;
    end else if (free_wins) begin
      issue      = next_free_q;
      issue_next = next_free_q + 1'b1;
    end
  end

  assign immediate = accept && !due_wins && !free_wins;

  // ==========================================================================
  // PENDING QUEUE
  // ==========================================================================
  logic   [  PtrW-1:0] write_ptr_q;
  logic   [  PtrW-1:0] read_ptr_q;
  logic   [ FillW-1:0] stored_q;
  entry_t              head;
  entry_t              entry_in;
  logic   [EntryW-1:0] head_bits;
  logic                push;
  logic                pop;
  logic   [ TimeW-1:0] now_next_q;

  // Holds now + 1 from the second cycle after reset on, and the queue is empty before that.
  always_ff @(posedge clk) begin
    if (!rst_n) now_next_q <= '0;
    else now_next_q <= now + TimeW'(2);
  end

  assign entry_in.issue = issue;
  assign entry_in.late = late;
  assign push = accept && !immediate;
  assign head = entry_t'(head_bits);
  assign pop = stored_q != '0 && head.issue == now_next_q;

  cb_ram_ff #(
      .Depth(TrigQueueDepth),
      .Width(EntryW)
  ) u_entries (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_ptr_q),
      .wr_data(entry_in),
      .rd_addr(read_ptr_q),
      .rd_data(head_bits)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      pending_q   <= '0;
      next_free_q <= '0;
    end else begin
      if (push) write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
      stored_q  <= stored_q + FillW'(push) - FillW'(pop);
      pending_q <= pending_q + FillW'(accept) - FillW'(pin_q);
      if (accept) next_free_q <= issue_next;
    end
  end

  // ==========================================================================
  // PIN
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_q      <= 1'b0;
      pin_late_q <= 1'b0;
    end else begin
      pin_q      <= pop || immediate;
      pin_late_q <= pop ? head.late : immediate && late;
    end
  end

  assign trigger      = pin_q;
  assign trigger_late = pin_late_q;

  // ==========================================================================
  // OUTCOME
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome_valid   <= 1'b0;
      outcome_issued  <= 1'b0;
      outcome_late    <= 1'b0;
      outcome_dropped <= 1'b0;
    end else begin
      outcome_valid   <= s2_valid;
      outcome_issued  <= accept;
      outcome_late    <= accept && late;
      outcome_dropped <= drop;
    end
  end

endmodule
