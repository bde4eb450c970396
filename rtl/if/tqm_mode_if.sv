// =============================================================================
// tqm_mode_if.sv : sequencer decisions for each channel's next symbol
// =============================================================================

// The sequencer rewrites a channel's entries at TSupWr of each of its slots,
// so they hold from then until after the channel's next issue.
interface tqm_mode_if;
  import tqm_pkg::*;

  mode_t [NumCh-1:0] mode;
  logic  [NumCh-1:0] save;  // next slot saves coefficients and frequency
  logic  [NumCh-1:0] restore;  // next slot restores them
  logic  [NumCh-1:0] first;  // next beat carries FIRST

  logic  [NumCh-1:0] restart;  // restart runs in this cycle
  logic  [NumCh-1:0] saved_valid;  // a save exists for the channel

  modport sup(
      output mode,
      output save,
      output restore,
      output first,
      input restart,
      input saved_valid
  );
  modport ctx(
      input mode,
      input save,
      input restore,
      input first,
      output restart,
      output saved_valid
  );
  modport car(input restart);
endinterface
