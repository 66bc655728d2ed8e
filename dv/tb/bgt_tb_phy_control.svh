// PHY control of both ends of the link

class bgt_tb_phy_control;
  bit enabled;
  bit dut_leader;
  phase_e dut_state;
  phase_e partner_state;
  bit partner_ok;

  // Settings, in cycles
  longint partner_ok_delay;
  longint idle_cycles;
  longint min_state_cycles;
  longint leader_silent_cycles;
  real follower_ppm;
  bit align_leader_clock;

  // Role for the next start, taken on the edge that leaves IDLE
  bit role_pending;
  bit pending_leader;

  // Link state
  longint state_start;
  longint partner_state_start;
  longint dut_signal_start;
  bit last_status;
  bit started;

  // Records of the current start
  longint link_start;
  longint training_entry;
  longint data_entry;
  longint ok_rises[$];
  longint ok_drops[$];
  int starts;
  int drops_in_data;
  bit quiet;

  function new();
    enabled = 1'b0;
    dut_leader = 1'b1;
    dut_state = PHASE_IDLE;
    partner_state = PHASE_IDLE;
    partner_ok = 1'b0;
    partner_ok_delay = 4000;
    idle_cycles = 64;
    min_state_cycles = 64;
    leader_silent_cycles = 0;
    follower_ppm = 0.0;
    align_leader_clock = 1'b0;
    role_pending = 1'b0;
    pending_leader = 1'b1;
    state_start = 0;
    partner_state_start = 0;
    dut_signal_start = -1;
    last_status = 1'b0;
    started = 1'b0;
    starts = 0;
    drops_in_data = 0;
    quiet = 1'b0;
    clear_records();
  endfunction

  function void clear_records();
    link_start = -1;
    training_entry = -1;
    data_entry = -1;
    ok_rises.delete();
    ok_drops.delete();
  endfunction

  function string state_name(phase_e state);
    case (state)
      PHASE_IDLE: return "IDLE";
      PHASE_SILENT: return "SILENT";
      PHASE_TRAINING: return "TRAINING";
      default: return "DATA";
    endcase
  endfunction

  function void report(longint cycle, string message);
    if (!quiet) $display("bgt_tb: phy control, cycle %0d: %s", cycle, message);
  endfunction

  // Cycle from which the line carries training symbols: the follower's link
  // start, because its partner trains from there, and the leader's own TRAINING
  function longint training_start();
    return dut_leader ? training_entry : link_start;
  endfunction

  // Begin from IDLE; the link leaves IDLE after idle_cycles
  function void start(longint cycle);
    enabled = 1'b1;
    started = 1'b1;
    go_idle(cycle);
  endfunction

  // Ask for a role at the next start, on the same edge as the phase leaves IDLE
  function void request_role(bit leader);
    role_pending   = 1'b1;
    pending_leader = leader;
  endfunction

  // Take both ends back to IDLE
  function void go_idle(longint cycle);
    link_start = -1;
    training_entry = -1;
    data_entry = -1;
    dut_state = PHASE_IDLE;
    partner_state = PHASE_IDLE;
    partner_ok = 1'b0;
    dut_signal_start = -1;
    state_start = cycle;
    partner_state_start = cycle;
    report(cycle, "both ends in IDLE");
  endfunction

  function void set_dut_state(longint cycle, phase_e state);
    report(cycle, $sformatf(
           "DUT %s to %s (%s)", state_name(dut_state), state_name(state), role_name(dut_leader)));
    dut_state   = state;
    state_start = cycle;
  endfunction

  function void set_partner_state(longint cycle, phase_e state);
    report(cycle, $sformatf("partner %s to %s", state_name(partner_state), state_name(state)));
    partner_state = state;
    partner_state_start = cycle;
  endfunction

  // Advance both ends by one cycle on the status seen in the previous cycle
  function void advance(longint cycle, bit dut_status, bgt_tb_partner partner);
    bit dwell;

    // Record status edges
    if (dut_status && !last_status) begin
      ok_rises.push_back(cycle);
      report(cycle, $sformatf("Loc_rcvr_status OK in %s", state_name(dut_state)));
    end
    if (!dut_status && last_status) begin
      ok_drops.push_back(cycle);
      report(cycle, $sformatf("Loc_rcvr_status NOT_OK in %s", state_name(dut_state)));
    end
    last_status = dut_status;
    if (!enabled) return;

    // Partner receiver
    if (dut_signal_start < 0 && (dut_state == PHASE_TRAINING || dut_state == PHASE_DATA))
      dut_signal_start = cycle;
    if (!partner_ok && dut_signal_start >= 0 && cycle - dut_signal_start >= partner_ok_delay) begin
      partner_ok = 1'b1;
      report(cycle, "partner receiver OK");
    end

    dwell = (cycle - state_start) >= min_state_cycles;
    case (dut_state)
      PHASE_IDLE: begin
        if (cycle - state_start >= idle_cycles) begin
          if (role_pending) begin
            dut_leader   = pending_leader;
            role_pending = 1'b0;
          end
          partner.frequency_offset_ppm = dut_leader ? 0.0 : follower_ppm;
          if (dut_leader && align_leader_clock) partner.align_clock(real'(2 * cycle));
          clear_records();
          link_start = cycle;
          starts++;
          if (dut_leader && leader_silent_cycles == 0) begin
            set_dut_state(cycle, PHASE_TRAINING);
            training_entry = cycle;
          end else begin
            set_dut_state(cycle, PHASE_SILENT);
          end
          set_partner_state(cycle, dut_leader ? PHASE_SILENT : PHASE_TRAINING);
        end
      end
      PHASE_SILENT: begin
        if (dut_leader ? cycle - state_start >= leader_silent_cycles : dut_status && dwell) begin
          set_dut_state(cycle, PHASE_TRAINING);
          training_entry = cycle;
        end
      end
      PHASE_TRAINING: begin
        if (dut_status && partner_ok && dwell) begin
          set_dut_state(cycle, PHASE_DATA);
          data_entry = cycle;
        end
      end
      default: begin
        if (!dut_status) begin
          drops_in_data++;
          report(cycle, "status dropped in DATA, link restarts");
          go_idle(cycle);
          return;
        end
      end
    endcase

    // Partner PHY control, the opposite role
    dwell = (cycle - partner_state_start) >= min_state_cycles;
    case (partner_state)
      PHASE_SILENT: if (partner_ok && dwell) set_partner_state(cycle, PHASE_TRAINING);
      PHASE_TRAINING:
      if (partner_ok && dut_status && dwell && dut_state != PHASE_IDLE)
        set_partner_state(cycle, PHASE_DATA);
      default: ;
    endcase

    case (partner_state)
      PHASE_TRAINING: partner.mode = PARTNER_TRAINING;
      PHASE_DATA: partner.mode = PARTNER_PAM5;
      default: partner.mode = PARTNER_SILENT;
    endcase
  endfunction

  // TX symbol set of the DUT's PCS in the current state
  function tx_mode_e dut_tx_mode();
    case (dut_state)
      PHASE_TRAINING: return TX_IDLE_SYMBOLS;
      PHASE_DATA: return TX_PAM5;
      default: return TX_ZERO;
    endcase
  endfunction

endclass
