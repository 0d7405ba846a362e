// Checker constants

package bal_check_pkg;

  // Ladder bound shares per rung
  localparam int unsigned SEQUENCER_SHARE = 32;
  localparam int unsigned TIMEOUT_GRACE = 8;

endpackage
