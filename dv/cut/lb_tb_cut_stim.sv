// Stimulation sequencer. Four programs raise pulse requests from their own
// rate timers (program 0 also from a closed-loop trigger), and a round-robin
// arbiter hands them to one biphasic pulse state machine with cathodic,
// interphase, anodic and recovery phases. The amplitude comes from a ramp,
// the posture scaler or the PI controller, and a 6-to-64 switch matrix
// decoder selects the return contact for each pulse.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_stim
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_cfg_system_t                    system_q,
    input lb_tb_program_t    [NUM_PROGRAMS-1:0] program_q,
    input logic                                 trigger,
    input logic              [       AMP_W-1:0] amp_request,
    input logic              [       AMP_W-1:0] scaled_amp,
    input logic                                 lockout,
    input logic                                 therapy_allowed,
    input logic                                 magnet_flag,

    input  lb_tb_stim_program_t [NUM_PROGRAMS-1:0] timer_q,
    input  lb_tb_stim_t                            stim_q,
    input  lb_tb_stim_log_t                        log_q,
    output lb_tb_stim_program_t [NUM_PROGRAMS-1:0] timer_d,
    output lb_tb_stim_t                            stim_d,
    output lb_tb_stim_log_t                        log_d,
    output logic                                   phase_tick
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [COUNT_W-1:0] RECOVERY_TICKS = 16'd64;

  // Not every control bit or program field is used here
  /* verilator lint_off UNUSEDSIGNAL */
  lb_tb_ctrl_t                        ctrl;
  lb_tb_program_t                     selected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               period_tick;
  logic                               allowed;
  logic           [ NUM_PROGRAMS-1:0] program_trigger;
  logic           [ NUM_PROGRAMS-1:0] request;
  logic           [ NUM_PROGRAMS-1:0] grant;
  logic           [PROGRAM_IDX_W-1:0] winner;
  logic                               any_request;
  logic           [        AMP_W-1:0] level;
  logic           [        AMP_W-1:0] ceiling;
  logic                               pulse_done;
  logic           [          AMP_W:0] ramp_sum;
  logic           [        AMP_W-1:0] ramp_up;
  logic           [        AMP_W-1:0] ramp_down;
  logic                               ramp_due;
  logic           [ NUM_SWITCHES-1:0] switch_decode;

  assign ctrl = system_q.ctrl;
  assign period_tick = (stim_q.period_prescale == '1);
  assign phase_tick = (stim_q.tick_prescale == '1);
  assign allowed = ctrl.stim_enable && stim_q.allow_sync[1] && !stim_q.magnet_sync[1] && !lockout;

  // Program timers, program 0 also on a closed-loop trigger
  assign program_trigger = NUM_PROGRAMS'(ctrl.closed_loop && trigger);

  for (genvar g = 0; g < NUM_PROGRAMS; g++) begin : gen_timer
    lb_tb_cut_stim_timer u_timer (
        .state_q     (timer_q[g]),
        .enable      (allowed && ctrl.program_enable[g]),
        .period_tick (period_tick),
        .period      (program_q[g].period),
        .train_length(system_q.train_length),
        .trigger     (program_trigger[g]),
        .grant       (grant[g]),
        .state_d     (timer_d[g])
    );
    assign request[g] = timer_q[g].request;
  end

  // Round-robin arbiter, starting after the last program served
  always_comb begin
    logic [PROGRAM_IDX_W-1:0] candidate;

    winner = stim_q.last_program;
    any_request = 1'b0;
    for (int i = NUM_PROGRAMS; i >= 1; i--) begin
      candidate = stim_q.last_program + PROGRAM_IDX_W'(i);
      if (request[candidate]) begin
        winner = candidate;
        any_request = 1'b1;
      end
    end
  end

  assign grant = (stim_q.state == PULSE_IDLE && any_request && allowed) ?
      (NUM_PROGRAMS'(1) << winner) : '0;
  assign selected = program_q[winner];

  // Amplitude source
  always_comb begin
    if (ctrl.closed_loop) begin
      level = amp_request;
    end else if (ctrl.posture_enable) begin
      level = scaled_amp;
    end else begin
      level = stim_q.ramp_amp;
    end
  end

  // Program amplitude, limited by the source and the absolute limit
  assign ceiling = (level < system_q.amp_limit) ? level : system_q.amp_limit;
  assign pulse_done = (stim_q.state == PULSE_RECOVERY) && phase_tick && (stim_q.phase_count == '0);

  // Ramp steps
  assign ramp_sum = {1'b0, stim_q.ramp_amp} + {1'b0, system_q.amp_step};
  assign ramp_up = (ramp_sum >= {1'b0, system_q.amp_target}) ?
      system_q.amp_target : ramp_sum[AMP_W-1:0];
  assign ramp_down = (stim_q.ramp_amp < system_q.amp_step) ?
      '0 : stim_q.ramp_amp - system_q.amp_step;
  assign ramp_due = (stim_q.ramp_timer == system_q.ramp_interval);

  // Return contact decoder
  assign switch_decode = NUM_SWITCHES'(1) << system_q.switch_addr;

  always_comb begin
    stim_d = stim_q;
    stim_d.tick_prescale = stim_q.tick_prescale + 1'b1;
    stim_d.period_prescale = stim_q.period_prescale + 1'b1;
    stim_d.allow_sync = {stim_q.allow_sync[0], therapy_allowed};
    stim_d.magnet_sync = {stim_q.magnet_sync[0], magnet_flag};

    // Pulse state machine
    case (stim_q.state)
      PULSE_IDLE: begin
        if (|grant) begin
          stim_d.active_program = winner;
          stim_d.last_program = winner;
          stim_d.amplitude = (selected.amplitude < ceiling) ? selected.amplitude : ceiling;
          if (ctrl.alternate && stim_q.burst_count[0]) begin
            stim_d.anode   = selected.cathode & ~selected.anode;
            stim_d.cathode = selected.anode;
          end else begin
            stim_d.anode   = selected.anode;
            stim_d.cathode = selected.cathode & ~selected.anode;
          end
          stim_d.switch_enable = switch_decode;
          stim_d.state = PULSE_SETUP;
        end
      end
      PULSE_SETUP: begin
        stim_d.phase_count = COUNT_W'(selected.pulse_width);
        stim_d.state = PULSE_CATHODIC;
      end
      PULSE_CATHODIC: begin
        if (phase_tick) begin
          if (stim_q.phase_count == '0) begin
            if (ctrl.biphasic) begin
              stim_d.phase_count = COUNT_W'(program_q[stim_q.active_program].interphase);
              stim_d.state = PULSE_INTERPHASE;
            end else begin
              stim_d.phase_count = RECOVERY_TICKS;
              stim_d.state = PULSE_RECOVERY;
            end
          end else begin
            stim_d.phase_count = stim_q.phase_count - 1'b1;
          end
        end
      end
      PULSE_INTERPHASE: begin
        if (phase_tick) begin
          if (stim_q.phase_count == '0) begin
            stim_d.phase_count = COUNT_W'(program_q[stim_q.active_program].pulse_width);
            stim_d.state = PULSE_ANODIC;
          end else begin
            stim_d.phase_count = stim_q.phase_count - 1'b1;
          end
        end
      end
      PULSE_ANODIC: begin
        if (phase_tick) begin
          if (stim_q.phase_count == '0) begin
            stim_d.phase_count = RECOVERY_TICKS;
            stim_d.state = PULSE_RECOVERY;
          end else begin
            stim_d.phase_count = stim_q.phase_count - 1'b1;
          end
        end
      end
      PULSE_RECOVERY: begin
        if (phase_tick) begin
          if (pulse_done) begin
            stim_d.pulse_total = stim_q.pulse_total + 1'b1;
            stim_d.pulse_toggle = !stim_q.pulse_toggle;
            stim_d.burst_count = stim_q.burst_count + 1'b1;
            stim_d.switch_enable = '0;
            stim_d.anode = '0;
            stim_d.cathode = '0;
            stim_d.state = PULSE_IDLE;
          end else begin
            stim_d.phase_count = stim_q.phase_count - 1'b1;
          end
        end
      end
      default: stim_d.state = PULSE_IDLE;
    endcase

    // A lockout ends the pulse at once
    if (lockout) begin
      stim_d.switch_enable = '0;
      stim_d.anode = '0;
      stim_d.cathode = '0;
      stim_d.state = PULSE_IDLE;
    end

    // Amplitude ramp
    stim_d.ramp_timer = ramp_due ? '0 : stim_q.ramp_timer + 1'b1;
    case (stim_q.ramp_state)
      RAMP_IDLE: begin
        stim_d.ramp_amp = '0;
        if (ctrl.stim_enable) stim_d.ramp_state = RAMP_UP;
      end
      RAMP_UP: begin
        if (ramp_due) stim_d.ramp_amp = ramp_up;
        if (stim_q.ramp_amp == system_q.amp_target) stim_d.ramp_state = RAMP_HOLD;
        if (!ctrl.stim_enable) stim_d.ramp_state = RAMP_DOWN;
      end
      RAMP_HOLD: begin
        if (!ctrl.stim_enable) begin
          stim_d.ramp_state = RAMP_DOWN;
        end else if (stim_q.ramp_amp != system_q.amp_target) begin
          stim_d.ramp_state = RAMP_UP;
        end
      end
      RAMP_DOWN: begin
        if (ramp_due) stim_d.ramp_amp = ramp_down;
        if (stim_q.ramp_amp == '0) stim_d.ramp_state = RAMP_IDLE;
      end
      default: stim_d.ramp_state = RAMP_IDLE;
    endcase
    if (!ctrl.ramp_enable) begin
      stim_d.ramp_amp   = system_q.amp_target;
      stim_d.ramp_state = RAMP_IDLE;
    end
  end

  // Delivered pulses per program
  always_comb begin
    logic [NUM_PROGRAMS-1:0][9:0] delivered;

    delivered = log_q.delivered;
    if (pulse_done) delivered[stim_q.active_program] = delivered[stim_q.active_program] + 1'b1;
    log_d.delivered = delivered;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      stim_q.state inside {PULSE_IDLE, PULSE_SETUP, PULSE_CATHODIC, PULSE_INTERPHASE,
                           PULSE_ANODIC, PULSE_RECOVERY});
  a_electrodes_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      (stim_q.anode & stim_q.cathode) == '0);
  a_switch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $onehot0(
      stim_q.switch_enable
  ));
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $onehot0(grant));
`endif
`endif

endmodule
