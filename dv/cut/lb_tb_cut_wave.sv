// Waveform shaping behind the table RAM, and the stimulation output register.
// During a pulse phase the table is stepped on every phase tick, and the sample
// is scaled by the pulse amplitude. The table is used only once its last word
// has been written, and it is never written in test mode. The read data reach
// only the read and output registers and the stimulation outputs.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_wave
  import lb_tb_cut_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    // Assertions only
    input logic checks_off,

    input lb_tb_cfg_system_t                   system_q,
    input lb_tb_stim_t                         stim_q,
    input logic                                phase_tick,
    input logic                                table_write,
    input logic              [WAVE_ADDR_W-1:0] table_addr,
    input logic              [WAVE_DATA_W-1:0] table_data,

    input  lb_tb_wave_read_t read_q,
    input  lb_tb_wave_out_t  out_q,
    output lb_tb_wave_read_t read_d,
    output lb_tb_wave_out_t  out_d
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [WAVE_ADDR_W-1:0] LAST_WORD = '1;

  logic                      cathodic;
  logic                      anodic;
  logic [   WAVE_DATA_W-1:0] read_data;
  logic [NUM_ELECTRODES-1:0] electrodes;

  assign cathodic = (stim_q.state == PULSE_CATHODIC);
  assign anodic   = (stim_q.state == PULSE_ANODIC);

  lb_tb_ram u_ram (
      .clk         (clk),
      .write_enable(table_write && !test_mode),
      .write_addr  (table_addr),
      .write_data  (table_data),
      .read_addr   (read_q.index),
      .read_data   (read_data)
  );

  always_comb begin
    read_d = read_q;
    if (table_write && (table_addr == LAST_WORD)) read_d.table_valid = 1'b1;
    if (!(cathodic || anodic)) begin
      read_d.index = '0;
    end else if (phase_tick) begin
      read_d.index = read_q.index + 1'b1;
    end
    read_d.sample_valid = system_q.ctrl.wave_enable && read_q.table_valid && (cathodic || anodic);
    if (read_q.sample_valid) read_d.sample = read_data;
    read_d.scaled = read_q.sample * stim_q.amplitude;
  end

  assign electrodes = cathodic ? stim_q.cathode : (anodic ? stim_q.anode : '0);

  always_comb begin
    out_d = out_q;
    out_d.code = read_q.table_valid ? read_q.scaled[WORD_W-1:WORD_W-AMP_W] : stim_q.amplitude;
    out_d.stim_out = (cathodic || anodic) ? {out_q.code, electrodes} : '0;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_quiet_between_pulses :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      stim_q.state == PULSE_IDLE |=> out_q.stim_out[ELECTRODE_FIELD_W-1:0] == '0);
`endif
`endif

endmodule
