// =============================================================================
// tqm_met_if.sv : per-symbol metrics to the sequencer
// =============================================================================

// Every field is valid in the cycle TMet after issue.
interface tqm_met_if;
  import tqm_pkg::*;

  logic         valid;

  // slicer
  logic  [15:0] mer_db;  // last complete window, Q8.8 dB
  logic         mer_new;  // a window completed with this symbol
  logic  [15:0] err_short;  // short error power

  // equalizer
  logic  [15:0] cma_cost;  // short CMA cost
  logic  [15:0] tap_energy;  // last complete measure
  logic         coef_sat;  // a coefficient saturated in this slot

  // carrier
  logic         fd_lock;
  logic         sweep_expired;  // dwell at the sweep position expired
  logic         phase_jump;
  logic         phase_dir;  // 1 for +90 degrees
  logic         phase_dir_valid;  // phase_dir holds a direction
  logic  [31:0] car_freq;  // fine loop integrator, cycles per symbol 2^-32

  // timing and gain
  logic  [31:0] tim_freq;  // loop integrator
  logic  [15:0] power;  // long average power, log scale
  corr_t        band_corr;  // band-edge correlation average

  modport slc(output valid, output mer_db, output mer_new, output err_short);
  modport eq(output cma_cost, output tap_energy, output coef_sat);
  modport car(
      output fd_lock,
      output sweep_expired,
      output phase_jump,
      output phase_dir,
      output phase_dir_valid,
      output car_freq
  );
  modport tim(output tim_freq);
  modport agc(output power, output band_corr);
  modport sup(
      input valid,
      input mer_db,
      input mer_new,
      input err_short,
      input cma_cost,
      input tap_energy,
      input coef_sat,
      input fd_lock,
      input sweep_expired,
      input phase_jump,
      input phase_dir,
      input phase_dir_valid,
      input car_freq,
      input tim_freq,
      input power,
      input band_corr
  );
endinterface
