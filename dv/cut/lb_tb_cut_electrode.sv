// Charge balance, compliance and impedance monitors of one electrode
module lb_tb_cut_electrode
  import lb_tb_cut_pkg::*;
(
    input  lb_tb_electrode_t                   state_q,
    input  logic                               cathodic,
    input  logic                               anodic,
    input  logic                               pulse_active,
    input  logic                               is_anode,
    input  logic                               is_cathode,
    input  logic             [      AMP_W-1:0] amplitude,
    input  logic             [    COUNT_W-1:0] charge_limit,
    input  logic                               compliance,
    input  logic                               impedance_sample,
    input  logic             [IMPEDANCE_W-1:0] impedance,
    input  logic             [IMPEDANCE_W-1:0] impedance_low,
    input  logic             [IMPEDANCE_W-1:0] impedance_high,
    output lb_tb_electrode_t                   state_d
);

  localparam int unsigned BLEED_SHIFT = 6;

  logic [CHARGE_W-1:0] magnitude;
  logic [CHARGE_W-1:0] bleed;

  assign magnitude = state_q.charge[CHARGE_W-1] ? -state_q.charge : state_q.charge;
  assign bleed = $signed(state_q.charge) >>> BLEED_SHIFT;

  always_comb begin
    state_d = state_q;

    // Charge integration, with passive bleed between pulses
    if (cathodic && is_cathode) begin
      state_d.charge = state_q.charge - CHARGE_W'(amplitude);
    end else if (anodic && is_anode) begin
      state_d.charge = state_q.charge + CHARGE_W'(amplitude);
    end else if (!pulse_active) begin
      state_d.charge = state_q.charge - bleed;
    end
    state_d.over_limit = magnitude > {charge_limit, 8'h00};

    // Fault debounce counters
    if (state_q.over_limit) begin
      if (state_q.fault_count != '1) state_d.fault_count = state_q.fault_count + 1'b1;
    end else begin
      state_d.fault_count = '0;
    end
    if (compliance && pulse_active) begin
      if (state_q.compliance_count != '1)
        state_d.compliance_count = state_q.compliance_count + 1'b1;
    end else begin
      state_d.compliance_count = '0;
    end

    // Impedance check
    if (impedance_sample) begin
      state_d.impedance = impedance;
      state_d.impedance_fault = (impedance < impedance_low) || (impedance > impedance_high);
    end
  end

endmodule
