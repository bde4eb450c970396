// =============================================================================
// tqm_pkg.sv : shared types, slot timeline and register map
// =============================================================================

package tqm_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned NumCh      = 16;
  localparam int unsigned ChW        = 4;
  localparam int unsigned SlotCycles = 4;
  localparam int unsigned PhaseW     = 2;
  localparam int unsigned SeqW       = 16;

  localparam int unsigned InW        = 12;  // input sample component
  localparam int unsigned MixW       = 13;  // coarse mixer output component
  localparam int unsigned DataW      = 16;  // datapath component
  localparam int unsigned SoftW      = 10;  // soft output component
  localparam int unsigned LevelW     = 4;   // decision level index
  localparam int unsigned DecW       = 5;   // decision as signed odd integer
  localparam int unsigned CoefW      = 24;  // stored equalizer coefficient
  localparam int unsigned PhaseAccW  = 24;  // DCO and coarse mixer phase
  localparam int unsigned TimNcoW    = 32;  // timing NCO, U8.24 samples
  localparam int unsigned CorrW      = 32;  // band-edge correlation component

  localparam int unsigned BufDepth   = 32;  // samples per channel
  localparam int unsigned BufBanks   = 4;
  localparam int unsigned BufPtrW    = 5;
  localparam int unsigned BalW       = 7;   // signed sample balance
  localparam int unsigned NeedW      = 5;
  localparam int unsigned WinOffW    = 5;   // window start from the read base

  localparam int unsigned FfeTaps    = 16;
  localparam int unsigned DfeTaps    = 24;
  localparam int unsigned EqLanes    = 24;
  localparam int unsigned MfTaps     = 24;
  localparam int unsigned MfUnique   = 12;
  localparam int unsigned MfBanks    = 4;
  localparam int unsigned MfCoefW    = 16;

  localparam int unsigned OutQDepth  = 8;
  localparam int unsigned OutDataW   = 40;
  localparam int unsigned CntW       = 16;  // saturating event counters

  // Constellation grid spacing at the equalizer input and output
  localparam int unsigned GridShift  = 9;   // one grid unit is 512 LSB
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Slot timeline, cycles after issue
  // ---------------------------------------------------------------------------
  // A segment read with address at cycle A returns data at A+1. A unit drives
  // its write data at cycle W and the context store writes in that cycle.
  // Single-port RAM segments keep their read and write cycles on distinct
  // slot phases.
  // verilog_format: off
  localparam int unsigned TTimRd     = 0;   // TIM read address (flops)
  localparam int unsigned TCarRd     = 1;   // CAR read address (flops)
  localparam int unsigned TAgcRd     = 12;  // AGC read address (flops)
  localparam int unsigned TLineRd    = 17;  // TIM line read address, phase 1
  localparam int unsigned TLineWr    = 19;  // TIM line write, phase 3
  localparam int unsigned TEqRd      = 22;  // EQ read address (flops)
  localparam int unsigned TEqLineRd  = 22;  // EQ line read address, phase 2
  localparam int unsigned TCoefRd    = 23;  // COEF read address, phase 3
  localparam int unsigned TEqLineWr  = 31;  // EQ line write, phase 3
  localparam int unsigned TCoefWr    = 32;  // COEF live row write, phase 0
  localparam int unsigned TCoefSave  = 33;  // COEF saved row write, phase 1
  localparam int unsigned TAgcWr     = 34;  // AGC write
  localparam int unsigned TSlcRd     = 34;  // SLC read address (flops)
  localparam int unsigned TTimWr     = 38;  // TIM write
  localparam int unsigned TSupRd     = 40;  // SUP read address (flops)
  localparam int unsigned TSlcWr     = 50;  // SLC write
  localparam int unsigned TEqWr      = 51;  // EQ write
  localparam int unsigned TCarWr     = 52;  // CAR write
  localparam int unsigned TSupWr     = 54;  // SUP write and next modes
  localparam int unsigned TLastWr    = 54;
  localparam int unsigned LWb        = 56;  // issue spacing of one channel

  // Inter-unit links, cycle in which the valid strobe is high
  localparam int unsigned TWinMid    = 3;   // mid window request to buffer
  localparam int unsigned TWinOn     = 4;   // on-time window request
  localparam int unsigned LBuf       = 1;   // buffer read latency
  localparam int unsigned LMix       = 5;   // coarse mixer latency
  localparam int unsigned TMixMid    = TWinMid + LBuf + LMix;  // 9
  localparam int unsigned TMixOn     = TWinOn + LBuf + LMix;   // 10
  localparam int unsigned TInterp    = 19;  // interpolator outputs to AGC
  localparam int unsigned TGate      = 24;  // freeze decision of this slot
  localparam int unsigned TMf        = 26;  // matched filter outputs to AGC
  localparam int unsigned TAgcOut    = 29;  // scaled samples to TIM and EQ
  localparam int unsigned TNeed      = 38;  // samples consumed, next need
  localparam int unsigned TEqOut     = 39;  // equalizer output to CAR
  localparam int unsigned TY         = 43;  // equalized sample to SLC
  localparam int unsigned TSlc       = 45;  // decision, error, soft output
  localparam int unsigned TMet       = 48;  // window metrics to SUP
  localparam int unsigned TErr       = 49;  // FFE-domain error to EQ
  localparam int unsigned TOut       = 52;  // output beat to the queues
  localparam int unsigned TCoarse    = 52;  // coarse frequency to the mixer
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Modes and states
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    QAM16  = 3'd0,
    QAM32  = 3'd1,
    QAM64  = 3'd2,
    QAM128 = 3'd3,
    QAM256 = 3'd4
  } qam_e;

  typedef enum logic [2:0] {
    SUP_OFF     = 3'd0,
    SUP_ACQUIRE = 3'd1,
    SUP_TRACK   = 3'd2,
    SUP_LOCKED  = 3'd3,
    SUP_WARM    = 3'd4,
    SUP_COLD    = 3'd5
  } sup_state_e;

  typedef enum logic [1:0] {
    EQ_HOLD = 2'd0,
    EQ_CMA  = 2'd1,
    EQ_LMS  = 2'd2
  } eq_mode_e;

  typedef enum logic [1:0] {
    CAR_HOLD = 2'd0,
    CAR_FD   = 2'd1,
    CAR_DD   = 2'd2
  } car_mode_e;

  // ---------------------------------------------------------------------------
  // Per-channel configuration, active copy
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0] dfe_cma_shift;  // DFE step shift in CMA
    logic [7:0] dfe_limit;      // DFE tap limit in CMA, 2^-8 per LSB
    logic [3:0] main_tap;       // FFE cold-start main tap
    logic [1:0] mf_bank;
    qam_e       qam;
  } cfg_mode_t;

  typedef struct packed {
    logic [4:0] ki_lock_shift;  // gains while LOCKED
    logic [4:0] kp_lock_shift;
    logic [4:0] ki_shift;       // gains in every other state
    logic [4:0] kp_shift;
  } cfg_tim_gain_t;

  typedef struct packed {
    logic [4:0] ki_shift;
    logic [7:0] ki_mant;
    logic [4:0] kp_shift;
    logic [7:0] kp_mant;
  } cfg_car_gain_t;

  typedef struct packed {
    // verilog_format: off
    logic [4:0]  offload_shift;  // fine-to-coarse frequency offload
    logic [3:0]  agc_shift;      // AGC gain step
    // verilog_format: on
    logic [4:0]  mu_dfe_shift;
    logic [4:0]  mu_ffe_shift;
    logic [4:0]  mu_cma_shift;
  } cfg_adapt_t;

  typedef struct packed {
    // verilog_format: off
    logic [15:0] loss_err;       // short error power, loss of lock
    logic [15:0] acq_err;        // kept in the map, not read
    logic [15:0] save_mer;       // MER save level, Q8.8 dB
    logic [15:0] lock_mer;       // MER lock level, Q8.8 dB
    logic [15:0] track_timeout;  // symbols / 256
    // verilog_format: on
  } cfg_lock_t;

  typedef struct packed {
    // verilog_format: off
    logic [15:0] dwell;          // symbols / 16 per sweep position
    logic [15:0] step;           // sweep step, cycles per symbol 2^-16
    logic [15:0] range;          // sweep range, cycles per symbol 2^-16
    // verilog_format: on
  } cfg_sweep_t;

  typedef struct packed {
    // verilog_format: off
    logic [7:0]  hangover;       // symbols after the last impulse
    logic [11:0] max_len;        // longest freeze, symbols
    logic [3:0]  imp_shift;      // impulse threshold above average power
    // verilog_format: on
  } cfg_freeze_t;

  typedef struct packed {
    cfg_freeze_t   freeze;
    cfg_sweep_t    sweep;
    cfg_lock_t     lock;
    cfg_adapt_t    adapt;
    cfg_car_gain_t car_gain;
    cfg_tim_gain_t tim_gain;
    // verilog_format: off
    logic [15:0]   rate_ratio;   // Rs/Fs, U0.16
    logic [31:0]   tim_step;     // Fs/(2 Rs), U8.24 samples per half symbol
    // verilog_format: on
    cfg_mode_t     mode;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Sequencer modes of one symbol
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sup_state_e  state;
    eq_mode_e    eq_mode;
    logic        dfe_on;
    car_mode_e   car_mode;
    // verilog_format: off
    logic        freeze;         // hangover of an earlier impulse
    logic        reseed;         // reseed the AGC power references
    logic        fine;           // equalizer step shifts grow by 2
    // verilog_format: on
  } mode_t;

  // ---------------------------------------------------------------------------
  // Slot descriptor, valid at issue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ChW-1:0]  ch;
    // verilog_format: off
    logic [SeqW-1:0] seq;        // symbols of this channel since restart
    logic            init;       // units replace their context with reset values
    logic            restore;    // read the saved coefficient row and frequency
    logic            save;       // write coefficients and frequency to both rows
    logic            first;      // first symbol after restart or reacquire
    // verilog_format: on
    mode_t           mode;
    cfg_t            cfg;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Datapath words
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [InW-1:0] q;
    logic signed [InW-1:0] i;
  } smp_t;

  typedef struct packed {
    logic signed [MixW-1:0] q;
    logic signed [MixW-1:0] i;
  } mix_t;

  typedef struct packed {
    logic signed [DataW-1:0] q;
    logic signed [DataW-1:0] i;
  } cplx_t;

  typedef struct packed {
    logic signed [DecW-1:0] q;
    logic signed [DecW-1:0] i;
  } dec_t;

  typedef struct packed {
    logic signed [CorrW-1:0] q;
    logic signed [CorrW-1:0] i;
  } corr_t;

  // One half-symbol pair, mid then on-time
  typedef struct packed {
    cplx_t on;
    cplx_t mid;
  } pair_t;

  // Slot-phase gate from the AGC, high freezes every update of the slot
  typedef struct packed {
    logic       freeze;
    // verilog_format: off
    logic       impulse;         // impulse seen in this slot
    logic       loss;            // signal loss seen in this slot
    // verilog_format: on
  } gate_t;

  // Slicer result
  typedef struct packed {
    logic [SoftW-1:0]  soft_q;
    logic [SoftW-1:0]  soft_i;
    logic [LevelW-1:0] level_q;
    logic [LevelW-1:0] level_i;
    dec_t              dec;
    cplx_t             err;      // y minus the decided point
  } slc_res_t;

  // Metrics reported to the sequencer
  typedef struct packed {
    // verilog_format: off
    logic [15:0] mer_db;         // last complete window, Q8.8 dB
    logic        mer_new;        // a window completed in this slot
    logic [15:0] err_short;      // short error power
    logic [15:0] cma_cost;       // short CMA cost
    logic [15:0] tap_energy;     // last complete measure
    logic        fd_lock;        // frequency detector lock
    // verilog_format: on
    logic        phase_jump;
    // verilog_format: off
    logic        phase_dir;      // 1 for +90 degrees
    logic        phase_dir_valid;  // phase_dir holds a direction
    corr_t       band_corr;      // band-edge correlation average
    logic        sweep_expired;  // dwell at the sweep position expired
    // verilog_format: on
  } metric_t;

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic first;
    logic phase_jump;
    logic erasure;
    logic drop;
    logic locked;
  } beat_flags_t;

  typedef struct packed {
    logic [2:0]        rsvd;
    // verilog_format: off
    beat_flags_t       flags;    // bits 36:32
    logic [ChW-1:0]    ch;       // bits 31:28
    logic [LevelW-1:0] level_q;  // bits 27:24
    logic [LevelW-1:0] level_i;  // bits 23:20
    logic [SoftW-1:0]  soft_q;   // bits 19:10
    logic [SoftW-1:0]  soft_i;   // bits 9:0
    // verilog_format: on
  } beat_t;

  // ---------------------------------------------------------------------------
  // Register map, byte addresses
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned AddrW         = 12;

  localparam logic [11:0] RegId         = 12'h000;
  localparam logic [11:0] RegBuild      = 12'h004;
  localparam logic [11:0] RegChEnable   = 12'h008;
  localparam logic [11:0] RegChRestart  = 12'h00C;
  localparam logic [11:0] RegIrqStatus  = 12'h010;
  localparam logic [11:0] RegIrqEnable  = 12'h014;
  localparam logic [11:0] RegIrqSet     = 12'h018;
  localparam logic [11:0] RegDisCount   = 12'h01C;
  localparam logic [11:0] RegSnapCtrl   = 12'h020;
  localparam logic [11:0] RegSnapStatus = 12'h024;

  localparam logic [11:0] RegMfBase     = 12'h100;  // bank * 0x40 + tap * 4

  localparam logic [11:0] RegCfgBase    = 12'h400;  // channel * 0x40
  localparam logic [11:0] RegStatBase   = 12'h800;  // channel * 0x40
  localparam logic [11:0] RegSnapBase   = 12'hC00;

  // Channel configuration words
  localparam logic [5:0]  CfgMode       = 6'h00;
  localparam logic [5:0]  CfgTimStep    = 6'h04;
  localparam logic [5:0]  CfgRateRatio  = 6'h08;
  localparam logic [5:0]  CfgTimGain    = 6'h0C;
  localparam logic [5:0]  CfgCarGain    = 6'h10;
  localparam logic [5:0]  CfgAdapt      = 6'h14;
  localparam logic [5:0]  CfgLockMer    = 6'h18;
  localparam logic [5:0]  CfgLockErr    = 6'h1C;
  localparam logic [5:0]  CfgTimeout    = 6'h20;
  localparam logic [5:0]  CfgSweepRange = 6'h24;
  localparam logic [5:0]  CfgSweepDwell = 6'h28;
  localparam logic [5:0]  CfgFreeze     = 6'h2C;
  localparam logic [5:0]  CfgCarLock    = 6'h30;

  // Channel status words
  localparam logic [5:0]  StatState     = 6'h00;
  localparam logic [5:0]  StatMer       = 6'h04;
  localparam logic [5:0]  StatCarFreq   = 6'h08;
  localparam logic [5:0]  StatTimFreq   = 6'h0C;
  localparam logic [5:0]  StatPower     = 6'h10;
  localparam logic [5:0]  StatSticky    = 6'h14;
  localparam logic [5:0]  StatDrops     = 6'h18;
  localparam logic [5:0]  StatOverflows = 6'h1C;
  localparam logic [5:0]  StatLockLoss  = 6'h20;
  localparam logic [5:0]  StatWarm      = 6'h24;
  localparam logic [5:0]  StatCold      = 6'h28;
  localparam logic [5:0]  StatDiverge   = 6'h2C;
  localparam logic [5:0]  StatPhaseJump = 6'h30;
  localparam logic [5:0]  StatImpulse   = 6'h34;
  localparam logic [5:0]  StatLocks     = 6'h38;

  localparam logic [31:0] IdValue       = 32'h5451_414D;

  // Interrupt causes
  localparam int unsigned IrqInOverflow = 0;
  localparam int unsigned IrqOutDrop    = 1;
  localparam int unsigned IrqLock       = 2;
  localparam int unsigned IrqLockLoss   = 3;
  localparam int unsigned IrqReacquire  = 4;
  localparam int unsigned IrqDiverge    = 5;
  localparam int unsigned IrqPhaseJump  = 6;
  localparam int unsigned IrqImpulse    = 7;
  localparam int unsigned IrqSaturate   = 8;
  localparam int unsigned IrqSnapDone   = 9;
  localparam int unsigned IrqW          = 10;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [PhaseW-1:0] slot_phase(input int unsigned offset);
    return PhaseW'(offset % SlotCycles);
  endfunction

endpackage
