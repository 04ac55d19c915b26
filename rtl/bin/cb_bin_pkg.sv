// Records passed between the parts of the time binner.
package cb_bin_pkg;
  import cb_pkg::*;

  localparam int DigitW = 4;  // radix of the two sort passes
  localparam int NumDigits = 1 << DigitW;
  localparam int SealCntW = 6;  // steps covered by one timer seal group
  localparam int InfoDepth = 64;  // started steps waiting for their descriptor
  localparam int DoneDepth = 4;  // finished steps waiting in each lane
  localparam int PartHitsW = 14;  // hits of one port's samples in one step, at most 2046
  localparam int QueueHitsW = 11;  // hits of one sample or seal token, at most 2046
  localparam int QueueGsnW = 4;  // GSN bits kept in a queue entry for the checker
  localparam int HeadDepth = 4;  // flip-flop entries in front of the queue macro
  localparam int LongestLatency = 1023;
  localparam int ShortestPeriod = 72;

  // Steps with a sample on every channel that a port can queue outside a queue hold
  function automatic int queue_steps(input int ch_per_port);
    return (LongestLatency + 2 * ch_per_port + 24) / ShortestPeriod - 1;
  endfunction

  // Macro rows of one sample queue, a power of two
  function automatic int queue_rows(input int ch_per_port);
    return 1 << $clog2(queue_steps(ch_per_port) * (ch_per_port + 1));
  endfunction

  // Sample or seal token as stored in a sample queue
  typedef struct packed {
    smp_kind_e             kind;
    logic [QueueGsnW-1:0]  gsn_low;
    logic [InW-1:0]        input_idx;
    logic [ValW-1:0]       value;
    logic [QueueHitsW-1:0] hits;
  } queue_entry_t;

  // Real-time facts of one step, written when the step ends
  typedef struct packed {
    logic [GsnW-1:0]  gsn;
    logic [WseqW-1:0] win_seq;
    logic [StepW-1:0] step;
    logic             last;
    logic             eos;
    logic [PqW-1:0]   pq_idx;
    logic [TimeW-1:0] t_end;
    logic [TimeW-1:0] t_release;
  } step_info_t;

  // One lane's share of a finished step
  typedef struct packed {
    logic [GsnW-1:0]     gsn;
    logic [PoolCntW-1:0] count;
    logic [PoolAw-1:0]   base;
    logic [HitsW-1:0]    hits;
    logic [HitsW-1:0]    masked;
  } lane_done_t;

  // Timer seal group: steps that reach their seal cycle together
  typedef struct packed {
    logic [TimeW-1:0]    due;  // seal cycle minus one
    logic [SealCntW-1:0] count;
  } seal_group_t;

  typedef logic [NumDigits-1:0][PoolCntW-1:0] histogram_t;

  // Sort key digit: the value is inverted so that ascending passes give descending values
  function automatic logic [DigitW-1:0] sort_digit(input logic [ValW-1:0] value, input logic high);
    logic [ValW-1:0] key;
    key = ~value;
    return high ? key[ValW-1:DigitW] : key[DigitW-1:0];
  endfunction

endpackage
