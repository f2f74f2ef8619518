// Stimulation safety monitor. Each electrode integrates the delivered charge
// and debounces compliance faults, an impedance scan visits the electrodes
// between pulses, and a watchdog expects a pulse or a host write within its
// period. Any fault moves the fault state machine to a timed lockout that
// stops the pulse sequencer.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_safety
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_cfg_system_t system_q,
    input lb_tb_cfg_match_t  match_q,
    input lb_tb_core_in_t    core_in,
    input lb_tb_stim_t       stim_q,
    input logic              host_write,

    input  lb_tb_electrode_t [NUM_ELECTRODES-1:0] electrode_q,
    input  lb_tb_safety_t                         safety_q,
    output lb_tb_electrode_t [NUM_ELECTRODES-1:0] electrode_d,
    output lb_tb_safety_t                         safety_d,
    output logic                                  lockout
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [EVENT_CODE_W-1:0] FAULT_WATCHDOG = 8'h80;
  localparam logic [EVENT_CODE_W-1:0] FAULT_CHARGE = 8'h40;
  localparam logic [EVENT_CODE_W-1:0] FAULT_COMPLIANCE = 8'h20;
  localparam logic [EVENT_CODE_W-1:0] FAULT_IMPEDANCE = 8'h10;
  localparam logic [EVENT_CODE_W-1:0] FAULT_LEAD = 8'h08;

  logic                           cathodic;
  logic                           anodic;
  logic                           pulse_active;
  logic                           kick;
  logic [NUM_ELECTRODES-1:0]      over_limit;
  logic [NUM_ELECTRODES-1:0]      charge_fault;
  logic [NUM_ELECTRODES-1:0]      compliance_fault;
  logic [NUM_ELECTRODES-1:0]      impedance_fault;
  logic [NUM_ELECTRODES-1:0]      lead_fault;
  logic [NUM_ELECTRODES-1:0][3:0] lead_level;
  logic [NUM_ELECTRODES-1:0]      impedance_sample;
  logic                           any_fault;
  logic [  EVENT_CODE_W-1:0]      fault_code;

  assign cathodic = (stim_q.state == PULSE_CATHODIC);
  assign anodic = (stim_q.state == PULSE_ANODIC);
  assign pulse_active = (stim_q.state != PULSE_IDLE);
  assign kick = (stim_q.state == PULSE_SETUP) || host_write;
  assign lead_level = core_in.lead_level;
  for (genvar g = 0; g < NUM_ELECTRODES; g++) begin : gen_lead
    assign lead_fault[g] = system_q.ctrl.stim_enable
        && (core_in.lead_open[g] || (lead_level[g] == '1));
  end

  // Electrodes
  assign impedance_sample = (safety_q.imp_state == IMP_MEASURE && core_in.impedance_valid) ?
      (NUM_ELECTRODES'(1) << safety_q.imp_index) : '0;

  for (genvar g = 0; g < NUM_ELECTRODES; g++) begin : gen_electrode
    lb_tb_cut_electrode u_electrode (
        .state_q         (electrode_q[g]),
        .cathodic        (cathodic),
        .anodic          (anodic),
        .pulse_active    (pulse_active),
        .is_anode        (stim_q.anode[g]),
        .is_cathode      (stim_q.cathode[g]),
        .amplitude       (stim_q.amplitude),
        .charge_limit    (system_q.charge_limit),
        .compliance      (core_in.compliance[g]),
        .impedance_sample(impedance_sample[g]),
        .impedance       (core_in.impedance),
        .impedance_low   (match_q.impedance_low),
        .impedance_high  (match_q.impedance_high),
        .state_d         (electrode_d[g])
    );
    assign over_limit[g] = electrode_q[g].over_limit;
    assign charge_fault[g] = (electrode_q[g].fault_count == '1);
    assign compliance_fault[g] = (electrode_q[g].compliance_count == '1);
    assign impedance_fault[g] = electrode_q[g].impedance_fault;
  end

  // Fault priority, lowest electrode first within a class
  always_comb begin
    fault_code = '0;
    for (int e = NUM_ELECTRODES - 1; e >= 0; e--) begin
      if (lead_fault[e]) fault_code = FAULT_LEAD | EVENT_CODE_W'(e);
    end
    for (int e = NUM_ELECTRODES - 1; e >= 0; e--) begin
      if (impedance_fault[e]) fault_code = FAULT_IMPEDANCE | EVENT_CODE_W'(e);
    end
    for (int e = NUM_ELECTRODES - 1; e >= 0; e--) begin
      if (compliance_fault[e]) fault_code = FAULT_COMPLIANCE | EVENT_CODE_W'(e);
    end
    for (int e = NUM_ELECTRODES - 1; e >= 0; e--) begin
      if (charge_fault[e]) fault_code = FAULT_CHARGE | EVENT_CODE_W'(e);
    end
    if (safety_q.watchdog_expired) fault_code = FAULT_WATCHDOG;
  end

  assign any_fault = (fault_code != '0);
  assign lockout = (safety_q.state == SAFE_FAULT) || (safety_q.state == SAFE_LOCKOUT)
      || core_in.charger;

  always_comb begin
    safety_d = safety_q;

    // Watchdog, off while its period is zero
    if (kick) begin
      safety_d.watchdog_count = system_q.watchdog_period;
    end else if (safety_q.watchdog_count != '0) begin
      safety_d.watchdog_count = safety_q.watchdog_count - 1'b1;
    end
    safety_d.watchdog_expired = (safety_q.watchdog_count == '0) && (system_q.watchdog_period != '0);

    // Fault state machine
    case (safety_q.state)
      SAFE_OK: begin
        if (any_fault) begin
          safety_d.fault_code = fault_code;
          safety_d.state = SAFE_FAULT;
        end else if (|over_limit) begin
          safety_d.state = SAFE_WARN;
        end
      end
      SAFE_WARN: begin
        if (any_fault) begin
          safety_d.fault_code = fault_code;
          safety_d.state = SAFE_FAULT;
        end else if (!(|over_limit)) begin
          safety_d.state = SAFE_OK;
        end
      end
      SAFE_FAULT: begin
        safety_d.lockout_timer = system_q.lockout_length;
        if (safety_q.fault_total != '1) safety_d.fault_total = safety_q.fault_total + 1'b1;
        safety_d.state = SAFE_LOCKOUT;
      end
      SAFE_LOCKOUT: begin
        if (safety_q.lockout_timer == '0) begin
          safety_d.state = SAFE_OK;
        end else begin
          safety_d.lockout_timer = safety_q.lockout_timer - 1'b1;
        end
      end
      default: safety_d.state = SAFE_OK;
    endcase

    // Impedance scan between pulses
    case (safety_q.imp_state)
      IMP_IDLE: begin
        if (system_q.ctrl.impedance_enable && !pulse_active) begin
          safety_d.imp_index  = '0;
          safety_d.imp_settle = '1;
          safety_d.imp_state  = IMP_SETTLE;
        end
      end
      IMP_SETTLE: begin
        if (safety_q.imp_settle == '0) begin
          safety_d.imp_state = IMP_MEASURE;
        end else begin
          safety_d.imp_settle = safety_q.imp_settle - 1'b1;
        end
      end
      IMP_MEASURE: begin
        if (core_in.impedance_valid) begin
          safety_d.imp_index  = safety_q.imp_index + 1'b1;
          safety_d.imp_settle = '1;
          if (safety_q.imp_index == SENSE_IDX_W'(NUM_ELECTRODES - 1)) begin
            safety_d.imp_state = IMP_IDLE;
          end else begin
            safety_d.imp_state = IMP_SETTLE;
          end
        end
      end
      default: safety_d.imp_state = IMP_IDLE;
    endcase
    if (pulse_active) safety_d.imp_state = IMP_IDLE;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      safety_q.imp_state inside {IMP_IDLE, IMP_SETTLE, IMP_MEASURE});
  a_fault_stops_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      safety_q.state == SAFE_LOCKOUT |-> stim_q.state == PULSE_IDLE);
`endif
`endif

endmodule
