// Checker constants

package bal_check_pkg;

  // Ladder bound shares per rung
  localparam int unsigned SEQUENCER_SHARE = 32;
  localparam int unsigned TIMEOUT_GRACE = 8;

  // Ladder bound counter width
  localparam int unsigned BOUND_BITS = 16;

  // Sequencer view of a job
  typedef enum logic [1:0] {
    SEQUENCER_IDLE,
    SEQUENCER_READS,
    SEQUENCER_DECODE,
    SEQUENCER_FAILED
  } sequencer_e;

endpackage
