// =============================================================================
// tqm_csr_if.sv : register block to the engine
// =============================================================================

interface tqm_csr_if;
  import tqm_pkg::*;

  // configuration, active copy per channel
  cfg_t        [  NumCh-1:0]                            cfg;
  logic        [  NumCh-1:0]                            enable;
  logic        [  NumCh-1:0]                            restart_req;  // pulse per channel
  logic signed [MfBanks-1:0][MfUnique-1:0][MfCoefW-1:0] mf_coef;

  // restart runs in this cycle, the active copy is loaded from the shadow
  logic        [  NumCh-1:0]                            restart_done;
  cfg_t        [  NumCh-1:0]                            cfg_shadow;

  // input and output events from the context store
  logic                                                 ev_overflow;
  logic        [    ChW-1:0]                            ev_overflow_ch;
  logic                                                 ev_disabled;
  logic                                                 ev_drop;
  logic        [    ChW-1:0]                            ev_drop_ch;

  // per-symbol status from the sequencer, at TSupWr
  logic                                                 st_valid;
  logic        [    ChW-1:0]                            st_ch;
  sup_state_e                                           st_state;
  logic                                                 st_saved_valid;
  logic        [       15:0]                            st_mer;
  logic        [       31:0]                            st_car_freq;
  logic        [       31:0]                            st_tim_freq;
  logic        [       15:0]                            st_power;
  logic                                                 st_coef_sat;
  logic                                                 ev_lock;
  logic                                                 ev_lock_loss;
  logic                                                 ev_warm;
  logic                                                 ev_cold;
  logic                                                 ev_diverge;
  logic                                                 ev_phase_jump;
  logic                                                 ev_phase_dir;
  logic                                                 ev_phase_valid;
  logic                                                 ev_impulse;

  modport regs(
      output cfg,
      output enable,
      output restart_req,
      output mf_coef,
      output cfg_shadow,
      input restart_done,
      input ev_overflow,
      input ev_overflow_ch,
      input ev_disabled,
      input ev_drop,
      input ev_drop_ch,
      input st_valid,
      input st_ch,
      input st_state,
      input st_saved_valid,
      input st_mer,
      input st_car_freq,
      input st_tim_freq,
      input st_power,
      input st_coef_sat,
      input ev_lock,
      input ev_lock_loss,
      input ev_warm,
      input ev_cold,
      input ev_diverge,
      input ev_phase_jump,
      input ev_phase_dir,
      input ev_phase_valid,
      input ev_impulse
  );

  modport ctx(
      input cfg,
      input enable,
      input restart_req,
      input cfg_shadow,
      output restart_done,
      output ev_overflow,
      output ev_overflow_ch,
      output ev_disabled,
      output ev_drop,
      output ev_drop_ch
  );

  modport sup(
      input enable,
      output st_valid,
      output st_ch,
      output st_state,
      output st_saved_valid,
      output st_mer,
      output st_car_freq,
      output st_tim_freq,
      output st_power,
      output st_coef_sat,
      output ev_lock,
      output ev_lock_loss,
      output ev_warm,
      output ev_cold,
      output ev_diverge,
      output ev_phase_jump,
      output ev_phase_dir,
      output ev_phase_valid,
      output ev_impulse
  );

  modport tim(input mf_coef);
endinterface
