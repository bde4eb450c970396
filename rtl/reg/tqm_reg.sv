// =============================================================================
// tqm_reg.sv : APB registers, counters and interrupt
// =============================================================================

module tqm_reg
  import tqm_pkg::*;
  import tqm_reg_pkg::*;
#(
    parameter bit CrossEn    = 1'b1,
    parameter bit SnapshotEn = 1'b1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic            [AddrW-1:0] paddr,
    input  logic            [     31:0] pwdata,
    input  logic            [      3:0] pstrb,
    input  logic            [      2:0] pprot,
    output logic            [     31:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output logic                        irq,
           tqm_csr_if.regs              csr,
           tqm_snap_if.regs             snap
);

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    AreaNone,
    AreaGlobal,
    AreaMf,
    AreaCfg,
    AreaStat,
    AreaSnap
  } area_e;

  typedef struct packed {
    area_e          area;
    logic [ChW-1:0] ch;
    logic [3:0]     word;
    logic [1:0]     bank;
    logic [5:0]     offset;
    logic           readable;
    logic           writable;
  } decode_t;

  function automatic decode_t decode(input logic [AddrW-1:0] addr);
    decode_t d;
    d        = '0;
    d.area   = AreaNone;
    d.ch     = addr[9:6];
    d.offset = addr[5:0];
    d.word   = addr[5:2];
    d.bank   = addr[7:6];
    if (addr[1:0] != 2'b00) return d;
    casez (addr[11:8])
      4'b0000: begin
        if (addr[7:0] <= RegSnapStatus[7:0]) begin
          d.area = AreaGlobal;
          d.readable = (addr[7:0] != RegIrqSet[7:0]);
          d.writable = (addr[7:0] != RegId[7:0]) && (addr[7:0] != RegBuild[7:0]) &&
                       (addr[7:0] != RegSnapStatus[7:0]);
        end
      end
      4'b0001: begin
        if (addr[5:2] < 4'(MfUnique)) begin
          d.area     = AreaMf;
          d.readable = 1'b1;
          d.writable = 1'b1;
        end
      end
      4'b01??: begin
        if (addr[5:2] < 4'(CfgWords)) begin
          d.area     = AreaCfg;
          d.readable = 1'b1;
          d.writable = 1'b1;
        end
      end
      4'b10??: begin
        if (addr[5:2] <= StatLocks[5:2]) begin
          d.area     = AreaStat;
          d.readable = 1'b1;
          d.writable = (addr[5:0] >= StatSticky);
        end
      end
      4'b110?: begin
        d.area     = AreaSnap;
        d.readable = 1'b1;
        d.writable = 1'b0;
      end
      default: d.area = AreaNone;
    endcase
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------
  logic    ready_q;
  logic    setup;
  logic    access;
  decode_t dec;
  logic    bad_q;
  logic    wr_en;

  // The read data and the error are taken in the setup phase, and again in an
  // access phase that is held because it met the last cycle of reset.
  assign setup  = psel && (!penable || !ready_q);
  assign access = psel && penable && ready_q;
  assign dec    = decode(paddr);

  // ready_q holds its value through the first cycle of a reset, so pready is
  // gated by rst_n. An access phase that meets that cycle is held to the end
  // of the reset and is then extended by the wait state of its last cycle.
  assign pready = ready_q && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  cfg_t        [  NumCh-1:0]                            cfg_shadow;
  cfg_t        [  NumCh-1:0]                            cfg_active;
  logic        [  NumCh-1:0]                            enable_q;
  logic        [  NumCh-1:0]                            restart_pending;
  logic        [  NumCh-1:0]                            restart_req;
  logic signed [MfBanks-1:0][MfUnique-1:0][MfCoefW-1:0] mf_coef;
  logic        [   IrqW-1:0]                            irq_status;
  logic        [   IrqW-1:0]                            irq_enable;
  logic                                                 irq_q;
  logic        [       15:0]                            dis_count;

  sup_state_e  [  NumCh-1:0]                            st_state;
  logic        [  NumCh-1:0]                            st_saved_valid;
  logic        [  NumCh-1:0]                            st_jump_dir;
  logic        [  NumCh-1:0]                            st_jump_valid;
  logic        [  NumCh-1:0][        15:0]              st_mer;
  logic        [  NumCh-1:0][        31:0]              st_car_freq;
  logic        [  NumCh-1:0][        31:0]              st_tim_freq;
  logic        [  NumCh-1:0][        15:0]              st_power;
  logic        [  NumCh-1:0][ StickyW-1:0]              sticky;
  logic        [  NumCh-1:0][CntWords-1:0][       15:0] counter;

  assign wr_en = access && pwrite && !bad_q;

  // ---------------------------------------------------------------------------
  // Write checks, taken in the setup phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
    end else if (setup) begin
      bad_q <= (dec.area == AreaNone) ||
               (pwrite && !dec.writable) ||
               (!pwrite && !dec.readable) ||
               (pwrite && pstrb != 4'hF) ||
               (pwrite && dec.area == AreaCfg && dec.word == 4'd0 &&
                !mode_ok(pwdata[2:0], CrossEn)) ||
          (pwrite && dec.area == AreaCfg && dec.word == 4'd1 && !step_ok(pwdata));
    end
  end

  // ---------------------------------------------------------------------------
  // Channel configuration, enable and restart
  // ---------------------------------------------------------------------------
  logic wr_enable;
  logic wr_restart;
  logic wr_cfg;

  assign wr_enable  = wr_en && dec.area == AreaGlobal && paddr[7:0] == RegChEnable[7:0];
  assign wr_restart = wr_en && dec.area == AreaGlobal && paddr[7:0] == RegChRestart[7:0];
  assign wr_cfg     = wr_en && dec.area == AreaCfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q    <= '0;
      restart_req <= '0;
    end else begin
      restart_req <= '0;
      if (wr_enable) begin
        enable_q    <= pwdata[NumCh-1:0];
        restart_req <= pwdata[NumCh-1:0] & ~enable_q;
      end
      if (wr_restart) restart_req <= pwdata[NumCh-1:0];
    end
  end

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_cfg
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cfg_shadow[ch]      <= cfg_reset();
        cfg_active[ch]      <= cfg_reset();
        restart_pending[ch] <= 1'b0;
      end else begin
        if (wr_cfg && dec.ch == ChW'(ch)) begin
          cfg_shadow[ch] <= cfg_write(cfg_shadow[ch], dec.word, pwdata);
        end
        if (csr.restart_done[ch]) cfg_active[ch] <= cfg_shadow[ch];

        // Pending reads set from the cycle after the requesting write
        if ((wr_restart && pwdata[ch]) || (wr_enable && pwdata[ch] && !enable_q[ch])) begin
          restart_pending[ch] <= 1'b1;
        end else if (csr.restart_done[ch]) begin
          restart_pending[ch] <= 1'b0;
        end
      end
    end
  end

  assign csr.cfg         = cfg_active;
  assign csr.cfg_shadow  = cfg_shadow;
  assign csr.enable      = enable_q;
  assign csr.restart_req = restart_req;

  // ---------------------------------------------------------------------------
  // Matched-filter banks
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < MfBanks; bank++) begin : g_bank
    for (genvar tap = 0; tap < MfUnique; tap++) begin : g_tap
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          mf_coef[bank][tap] <= tqm_mf_rom_pkg::MfCoefReset[bank][tap];
        end else if (wr_en && dec.area == AreaMf && dec.bank == 2'(bank) &&
                     dec.word == 4'(tap)) begin
          mf_coef[bank][tap] <= pwdata[MfCoefW-1:0];
        end
      end
    end
  end

  assign csr.mf_coef = mf_coef;

  // ---------------------------------------------------------------------------
  // Status capture
  // ---------------------------------------------------------------------------
  for (genvar ch = 0; ch < NumCh; ch++) begin : g_status
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        st_state[ch]       <= SUP_OFF;
        st_saved_valid[ch] <= 1'b0;
        st_jump_dir[ch]    <= 1'b0;
        st_jump_valid[ch]  <= 1'b0;
        st_mer[ch]         <= '0;
        st_car_freq[ch]    <= '0;
        st_tim_freq[ch]    <= '0;
        st_power[ch]       <= '0;
      end else if (csr.st_valid && csr.st_ch == ChW'(ch)) begin
        st_state[ch]       <= csr.st_state;
        st_saved_valid[ch] <= csr.st_saved_valid;
        if (csr.ev_phase_jump) begin
          st_jump_dir[ch]   <= csr.ev_phase_dir;
          st_jump_valid[ch] <= csr.ev_phase_valid;
        end
        st_mer[ch]      <= csr.st_mer;
        st_car_freq[ch] <= csr.st_car_freq;
        st_tim_freq[ch] <= csr.st_tim_freq;
        st_power[ch]    <= csr.st_power;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events, counters and sticky bits
  // ---------------------------------------------------------------------------
  logic [NumCh-1:0][CntWords-1:0] cnt_event;
  logic [NumCh-1:0][ StickyW-1:0] sticky_event;
  logic [NumCh-1:0]               st_hit;
  logic [NumCh-1:0]               ovf_hit;
  logic [NumCh-1:0]               drop_hit;

  always_comb begin
    for (int ch = 0; ch < NumCh; ch++) begin
      st_hit[ch]                       = csr.st_valid && csr.st_ch == ChW'(ch);
      ovf_hit[ch]                      = csr.ev_overflow && csr.ev_overflow_ch == ChW'(ch);
      drop_hit[ch]                     = csr.ev_drop && csr.ev_drop_ch == ChW'(ch);

      cnt_event[ch]                    = '0;
      cnt_event[ch][CntDrops]          = drop_hit[ch];
      cnt_event[ch][CntOverflows]      = ovf_hit[ch];
      cnt_event[ch][CntLockLoss]       = st_hit[ch] && csr.ev_lock_loss;
      cnt_event[ch][CntWarm]           = st_hit[ch] && csr.ev_warm;
      cnt_event[ch][CntCold]           = st_hit[ch] && csr.ev_cold;
      cnt_event[ch][CntDiverge]        = st_hit[ch] && csr.ev_diverge;
      cnt_event[ch][CntPhaseJump]      = st_hit[ch] && csr.ev_phase_jump;
      cnt_event[ch][CntImpulse]        = st_hit[ch] && csr.ev_impulse;
      cnt_event[ch][CntLocks]          = st_hit[ch] && csr.ev_lock;

      sticky_event[ch]                 = '0;
      sticky_event[ch][StickyOverflow] = ovf_hit[ch];
      sticky_event[ch][StickyDrop]     = drop_hit[ch];
      sticky_event[ch][StickySaturate] = st_hit[ch] && csr.st_coef_sat;
      sticky_event[ch][StickyLockLoss] = st_hit[ch] && csr.ev_lock_loss;
      sticky_event[ch][StickyImpulse]  = st_hit[ch] && csr.ev_impulse;
    end
  end

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_count
    logic wr_sticky;
    assign wr_sticky = wr_en && dec.area == AreaStat && dec.ch == ChW'(ch) &&
                       dec.offset == StatSticky;

    always_ff @(posedge clk) begin
      if (!rst_n) sticky[ch] <= '0;
      else if (wr_sticky) sticky[ch] <= (sticky[ch] & ~pwdata[StickyW-1:0]) | sticky_event[ch];
      else sticky[ch] <= sticky[ch] | sticky_event[ch];
    end

    for (genvar idx = 0; idx < CntWords; idx++) begin : g_word
      logic clear;
      assign clear = wr_en && dec.area == AreaStat && dec.ch == ChW'(ch) &&
                     dec.offset == StatDrops + 6'(4 * idx);

      // A clear in the cycle of an event leaves that event counted
      always_ff @(posedge clk) begin
        if (!rst_n) counter[ch][idx] <= '0;
        else if (clear) counter[ch][idx] <= {15'd0, cnt_event[ch][idx]};
        else counter[ch][idx] <= sat_inc(counter[ch][idx], cnt_event[ch][idx]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dis_count <= '0;
    end else if (wr_en && dec.area == AreaGlobal && paddr[7:0] == RegDisCount[7:0]) begin
      dis_count <= {15'd0, csr.ev_disabled};
    end else begin
      dis_count <= sat_inc(dis_count, csr.ev_disabled);
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot control
  // ---------------------------------------------------------------------------
  logic [ChW-1:0] snap_ch_q;
  logic           snap_done_q;
  logic           snap_start;
  logic           snap_sel_q;

  assign snap_start = SnapshotEn && wr_en && dec.area == AreaGlobal &&
                      paddr[7:0] == RegSnapCtrl[7:0] && pwdata[8] && !snap.busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_ch_q   <= '0;
      snap_done_q <= 1'b0;
      snap_sel_q  <= 1'b0;
    end else begin
      if (SnapshotEn && wr_en && dec.area == AreaGlobal && paddr[7:0] == RegSnapCtrl[7:0]) begin
        snap_ch_q <= pwdata[ChW-1:0];
      end
      if (snap_start) snap_done_q <= 1'b0;
      else if (snap.done) snap_done_q <= 1'b1;
      if (setup) snap_sel_q <= SnapshotEn && dec.area == AreaSnap && !pwrite;
    end
  end

  assign snap.start   = snap_start;
  assign snap.ch      = pwdata[ChW-1:0];
  assign snap.rd_addr = paddr[8:2];

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [IrqW-1:0] irq_event;
  logic            wr_irq_status;
  logic            wr_irq_enable;
  logic            wr_irq_set;

  assign wr_irq_status = wr_en && dec.area == AreaGlobal && paddr[7:0] == RegIrqStatus[7:0];
  assign wr_irq_enable = wr_en && dec.area == AreaGlobal && paddr[7:0] == RegIrqEnable[7:0];
  assign wr_irq_set    = wr_en && dec.area == AreaGlobal && paddr[7:0] == RegIrqSet[7:0];

  always_comb begin
    irq_event                = '0;
    irq_event[IrqInOverflow] = csr.ev_overflow;
    irq_event[IrqOutDrop]    = csr.ev_drop;
    irq_event[IrqLock]       = csr.st_valid && csr.ev_lock;
    irq_event[IrqLockLoss]   = csr.st_valid && csr.ev_lock_loss;
    irq_event[IrqReacquire]  = csr.st_valid && (csr.ev_warm || csr.ev_cold);
    irq_event[IrqDiverge]    = csr.st_valid && csr.ev_diverge;
    irq_event[IrqPhaseJump]  = csr.st_valid && csr.ev_phase_jump;
    irq_event[IrqImpulse]    = csr.st_valid && csr.ev_impulse;
    irq_event[IrqSaturate]   = csr.st_valid && csr.st_coef_sat;
    irq_event[IrqSnapDone]   = SnapshotEn && snap.done;
    if (wr_irq_set) irq_event = irq_event | pwdata[IrqW-1:0];
  end

  // An event in the cycle of its W1C leaves the cause set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_q      <= 1'b0;
    end else begin
      if (wr_irq_status) irq_status <= (irq_status & ~pwdata[IrqW-1:0]) | irq_event;
      else irq_status <= irq_status | irq_event;
      if (wr_irq_enable) irq_enable <= pwdata[IrqW-1:0];
      irq_q <= |(irq_status & irq_enable);
    end
  end

  // Gated for the same reason as pready
  assign irq = irq_q && rst_n;

  // ---------------------------------------------------------------------------
  // Read data, taken in the setup phase
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ReadZero,
    ReadGlobal,
    ReadMf,
    ReadCfg,
    ReadStat
  } read_e;

  logic  [       31:0]              global_value;
  logic  [       31:0]              stat_value;
  logic  [       31:0]              cfg_value;
  logic  [MfCoefW-1:0]              mf_value;
  logic  [       15:0][MfCoefW-1:0] mf_row;
  logic  [       15:0][       15:0] cnt_row;
  read_e                            read_sel;

  // Rows padded to 16 words so that no index passes the end of an array
  always_comb begin
    mf_row  = '0;
    cnt_row = '0;
    for (int tap = 0; tap < MfUnique; tap++) mf_row[tap] = mf_coef[dec.bank][tap];
    for (int idx = 0; idx < CntWords; idx++) cnt_row[idx] = counter[dec.ch][idx];
  end

  assign mf_value  = mf_row[dec.word];
  assign cfg_value = cfg_read(cfg_shadow[dec.ch], dec.word);

  always_comb begin
    case (paddr[7:0])
      RegId[7:0]:        global_value = IdValue;
      RegBuild[7:0]:     global_value = {16'd0, 8'(NumCh), 6'd0, SnapshotEn, CrossEn};
      RegChEnable[7:0]:  global_value = {16'd0, enable_q};
      RegChRestart[7:0]: global_value = {16'd0, restart_pending};
      RegIrqStatus[7:0]: global_value = {{(32 - IrqW) {1'b0}}, irq_status};
      RegIrqEnable[7:0]: global_value = {{(32 - IrqW) {1'b0}}, irq_enable};
      RegDisCount[7:0]:  global_value = {16'd0, dis_count};
      RegSnapCtrl[7:0]:  global_value = SnapshotEn ? {28'd0, snap_ch_q} : '0;
      RegSnapStatus[7:0]: begin
        global_value = SnapshotEn ? {18'd0, snap.count, 6'd0, snap_done_q, snap.busy} : '0;
      end
      default:           global_value = '0;
    endcase
  end

  always_comb begin
    stat_value = '0;
    case (dec.offset)
      StatState: begin
        stat_value = {
          22'd0,
          st_jump_valid[dec.ch],
          st_jump_dir[dec.ch],
          restart_pending[dec.ch],
          enable_q[dec.ch],
          st_saved_valid[dec.ch],
          st_state[dec.ch] == SUP_LOCKED,
          1'b0,
          st_state[dec.ch]
        };
      end
      StatMer:     stat_value = {16'd0, st_mer[dec.ch]};
      StatCarFreq: stat_value = st_car_freq[dec.ch];
      StatTimFreq: stat_value = st_tim_freq[dec.ch];
      StatPower:   stat_value = {16'd0, st_power[dec.ch]};
      StatSticky:  stat_value = {{(32 - StickyW) {1'b0}}, sticky[dec.ch]};
      default: begin
        if (dec.offset >= StatDrops) begin
          stat_value = {16'd0, cnt_row[4'((dec.offset-StatDrops)>>2)]};
        end
      end
    endcase
  end

  always_comb begin
    if (pwrite || !dec.readable) begin
      read_sel = ReadZero;
    end else begin
      case (dec.area)
        AreaGlobal: read_sel = ReadGlobal;
        AreaMf:     read_sel = ReadMf;
        AreaCfg:    read_sel = ReadCfg;
        AreaStat:   read_sel = ReadStat;
        default:    read_sel = ReadZero;
      endcase
    end
  end

  // Every candidate word is registered in the setup phase and the area is
  // selected in the access phase, which keeps the area select and the read
  // check off the path from paddr. The output mux reads registers only, so
  // prdata is the same in every cycle as with one read register.
  read_e               read_sel_q;
  logic  [       31:0] global_q;
  logic  [       31:0] stat_q;
  logic  [       31:0] cfg_q;
  logic  [MfCoefW-1:0] mf_q;
  logic  [       31:0] read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) read_sel_q <= ReadZero;
    else if (setup) read_sel_q <= read_sel;
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      global_q <= global_value;
      stat_q   <= stat_value;
      cfg_q    <= cfg_value;
      mf_q     <= mf_value;
    end
  end

  always_comb begin
    case (read_sel_q)
      ReadGlobal: read_q = global_q;
      ReadMf:     read_q = {16'd0, mf_q};
      ReadCfg:    read_q = cfg_q;
      ReadStat:   read_q = stat_q;
      default:    read_q = '0;
    endcase
  end

  assign pslverr = access && bad_q && rst_n;

  // Snapshot words come straight from the buffer's read register
  assign prdata  = snap_sel_q ? snap.rd_data : read_q;

  // Protection attributes are accepted and not checked
  logic unused_prot;
  assign unused_prot = ^pprot;

endmodule
