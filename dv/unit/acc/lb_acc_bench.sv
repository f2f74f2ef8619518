// lb_acc unit bench for one configuration: an APB driver, a register model
// written from the register table, a stand-in for the lb_seq handshake and,
// in the manufacturing build, a source of interval signatures
`timescale 1ns / 1ps

module lb_acc_bench
  import lb_pkg::*;
  import lb_reg_model_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
    parameter string NAME = "default",
    parameter int RANDOM_ACCESSES = 4000
) (
    output logic done,
    output int   errors,
    output int   checks
);

  // Cycles a JTAG access may wait for its slot
  localparam int JTAG_WAIT = 8;

  logic              clk;
  logic              rst_n;
  apb_req_t          apb_req;
  apb_rsp_t          apb_rsp;
  lb_prog_t          prog;
  lb_status_t        status;
  logic              busy;
  logic              apb_start;
  logic              apb_start_ok;
  logic              clear_done;
  logic              clear_missed;
  logic              irq_enable;
  logic              jtag_done;
  logic              jtag_error;
  logic       [31:0] jtag_rdata;
  logic              jtag_start;
  logic              sig_valid;
  logic       [ 2:0] sig_interval;
  logic       [63:0] sig_value;

  // JTAG access port
  logic              jtag_valid;
  logic              jtag_write;
  logic       [ 9:0] jtag_addr;
  logic       [31:0] jtag_wdata;

  // Signature store model
  logic       [63:0] model_sig    [8];
  logic              busy_before;

  // Register model, one word per RW address
  logic       [31:0] model_word   [int];
  int                rw_addresses [$];

  lb_acc #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .prog        (prog),
      .status      (status),
      .busy        (busy),
      .apb_start   (apb_start),
      .apb_start_ok(apb_start_ok),
      .clear_done  (clear_done),
      .clear_missed (clear_missed),
      .irq_enable   (irq_enable),
      .jtag_valid   (jtag_valid),
      .jtag_write   (jtag_write),
      .jtag_addr    (jtag_addr),
      .jtag_wdata   (jtag_wdata),
      .jtag_done    (jtag_done),
      .jtag_error   (jtag_error),
      .jtag_rdata   (jtag_rdata),
      .jtag_start   (jtag_start),
      .jtag_start_ok(1'b0),
      .sig_valid    (sig_valid),
      .sig_interval (sig_interval),
      .sig_value    (sig_value)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic error(string text);
    errors++;
    if (errors < 20) $display("ERROR %s @%0t: %s", NAME, $time, text);
  endtask

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endtask

  function automatic logic [31:0] expected_read(int addr);
    if (is_rw(CFG, addr)) return model_word[addr];
    if (is_sig(CFG, addr)) return sig_word(model_sig[(addr-A_SIG)/8], addr);
    if (addr == A_STATUS) return status_word(status);
    if (addr == A_ID) return id_word(CFG);
    return '0;
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic reset_model();
    foreach (rw_addresses[i])
      model_word[rw_addresses[i]] = reset_word(CFG, rw_addresses[i]);
    foreach (model_sig[k]) model_sig[k] = '0;
  endtask

  // lb_seq as seen after its own reset
  task automatic reset_seq();
    busy                = CFG.post_enable;
    apb_start_ok        = 1'b0;
    status              = '0;
    status.busy         = CFG.post_enable;
    status.post_pending = CFG.post_enable;
  endtask

  task automatic check_prog(string where);
    foreach (rw_addresses[i]) begin
      checks++;
      if (prog_word(prog, irq_enable, rw_addresses[i]) !== model_word[rw_addresses[i]])
        error($sformatf(
              "%s: register %03h holds %08h, expected %08h",
              where,
              rw_addresses[i],
              prog_word(
                  prog, irq_enable, rw_addresses[i]
              ),
              model_word[rw_addresses[i]]
              ));
    end
    if (!CFG.mfg) begin
      check(prog.compressed === CFG.post.compressed, "prog.compressed moved");
      check(prog.compactor_mask === CFG.post.compactor_mask, "prog.compactor_mask moved");
    end
  endtask

  task automatic idle();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'($urandom);
    apb_req.paddr   = 12'($urandom);
    apb_req.pwdata  = $urandom;
    apb_req.pstrb   = 4'($urandom);
  endtask

  // One APB transfer. It starts at the setup phase, one time step after a
  // rising edge, and returns one step after the edge that ends its access phase.
  // When setup_done is set, the setup phase was driven by the caller.
  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                     input logic [3:0] strb, input bit setup_done, output logic [31:0] rdata,
                     output logic err);
    bit expect_err;
    bit is_start;
    bit accept;
    int a;
    a = int'(addr);
    if (!setup_done) begin
      apb_req.psel    = 1'b1;
      apb_req.penable = 1'b0;
      apb_req.pwrite  = write;
      apb_req.paddr   = addr;
      apb_req.pwdata  = wdata;
      apb_req.pstrb   = strb;
      apb_req.pprot   = 3'($urandom);
      @(posedge clk);
      #1;
    end
    apb_req.penable = 1'b1;
    #2;

    // Expected response from the register table and the APB rules
    is_start = write && a == 'h000 && strb[0] && wdata[0];
    expect_err = !is_mapped(CFG, a) || (write && busy && a != 'h000) || (is_start && !apb_start_ok);
    accept = write && !expect_err;
    rdata = apb_rsp.prdata;
    err = apb_rsp.pslverr;
    check(apb_rsp.pready === 1'b1, $sformatf("pready low on %03h", a));
    check(apb_rsp.pslverr === expect_err, $sformatf(
          "pslverr %b on %s %03h, expected %b",
          apb_rsp.pslverr,
          write ? "write" : "read",
          a,
          expect_err
          ));
    if (!write && is_mapped(CFG, a))
      check(apb_rsp.prdata === expected_read(a), $sformatf(
            "read %03h gave %08h, expected %08h", a, apb_rsp.prdata, expected_read(a)));
    if (!write && !is_mapped(CFG, a))
      check(apb_rsp.prdata === '0, $sformatf("unmapped read %03h gave %08h", a, apb_rsp.prdata));
    check(apb_start === (accept && is_start), $sformatf("apb_start %b on %03h", apb_start, a));
    check(clear_done === (accept && a == 'h004 && strb[0] && wdata[1]), $sformatf(
          "clear_done %b", clear_done));
    check(clear_missed === (accept && a == 'h004 && strb[0] && wdata[7]), $sformatf(
          "clear_missed %b", clear_missed));

    @(posedge clk);
    if (accept && is_rw(CFG, a))
      model_word[a] = (model_word[a] & ~(strobe_bits(
          strb
      ) & rw_mask(a))) | (wdata & strobe_bits(
          strb
      ) & rw_mask(a));
    #1;
    idle();
    if (accept && is_start) begin
      busy         = 1'b1;
      apb_start_ok = 1'b0;
      status.busy  = 1'b1;
      @(posedge clk);
      #1;
    end
    check_prog($sformatf("after %s %03h", write ? "write" : "read", a));
  endtask

  task automatic read_check(logic [11:0] addr);
    logic [31:0] rdata;
    logic err;
    apb(addr, 1'b0, $urandom, 4'($urandom), 1'b0, rdata, err);
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] rdata;
    logic err;
    apb(addr, 1'b1, data, strb, 1'b0, rdata, err);
  endtask

  task automatic set_busy(bit value, bit start_ok);
    busy         = value;
    apb_start_ok = start_ok && !value;
    status.busy  = value;
  endtask

  task automatic reset_pulse(int cycles);
    rst_n = 1'b0;
    reset_seq();
    reset_model();
    repeat (cycles) begin
      @(posedge clk);
      #3;
      check(apb_rsp.pready === 1'b0, "pready high in reset");
      check(apb_rsp.pslverr === 1'b0, "pslverr high in reset");
      check(!apb_start && !clear_done && !clear_missed, "strobe in reset");
    end
    check_prog("in reset");
  endtask

  // Strobes only in an access phase, and the JTAG port stays quiet unless
  // asked in the manufacturing build
  always @(negedge clk) begin
    if (!(apb_req.psel && apb_req.penable))
      check(!apb_start && !clear_done && !clear_missed, "strobe outside an access phase");
    if (!rst_n) check(apb_rsp.pready === 1'b0, "pready high in reset");
    if (!(CFG.mfg && jtag_valid)) check(!jtag_done, "JTAG port active with no request");
    check(!jtag_start, "JTAG start with no START write");
    check(!(jtag_done && apb_req.psel && apb_req.penable), "JTAG access served in an APB access phase");
  end

  // Interval signatures: written at each compare and cleared when BUSY rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (model_sig[k]) model_sig[k] <= '0;
      busy_before <= 1'b0;
    end else begin
      busy_before <= busy;
      if (CFG.mfg && busy && !busy_before) begin
        foreach (model_sig[k]) model_sig[k] <= '0;
      end
      if (CFG.mfg && sig_valid) model_sig[sig_interval] <= sig_value;
    end
  end

  initial begin
    sig_valid    = 1'b0;
    sig_interval = '0;
    sig_value    = '0;
    forever begin
      @(negedge clk);
      sig_valid    = rst_n && ($urandom_range(0, 15) == 0);
      sig_interval = 3'($urandom);
      sig_value    = {$urandom, $urandom};
    end
  end

  // One JTAG access, raised one step after a clock edge and held until served.
  // The field build has no JTAG slot, so there it must never be served.
  task automatic jtag_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata);
    bit served;
    bit expect_err;
    int a;
    a          = int'(addr);
    jtag_valid = 1'b1;
    jtag_write = write;
    jtag_addr  = addr[11:2];
    jtag_wdata = wdata;
    served     = 1'b0;
    for (int cycle = 0; cycle < JTAG_WAIT && !served; cycle++) begin
      #1;
      served = jtag_done;
      if (!served) begin
        @(posedge clk);
        #1;
      end
    end
    if (!CFG.mfg) begin
      check(!served, "JTAG access served in the field build");
    end else if (!served) begin
      error($sformatf("JTAG access to %03h not served in %0d cycles", a, JTAG_WAIT));
    end else begin
      expect_err = !is_mapped(CFG, a) || (write && busy && a != 'h000);
      check(jtag_error === expect_err, $sformatf(
            "JTAG %s %03h error %b, expected %b", write ? "write" : "read", a, jtag_error, expect_err));
      if (!write && is_mapped(CFG, a))
        check(jtag_rdata === expected_read(a), $sformatf(
              "JTAG read %03h gave %08h, expected %08h", a, jtag_rdata, expected_read(a)));
      @(posedge clk);
      if (write && !expect_err && is_rw(CFG, a))
        model_word[a] = (model_word[a] & ~rw_mask(a)) | (wdata & rw_mask(a));
    end
    #1;
    jtag_valid = 1'b0;
    jtag_write = 1'($urandom);
    jtag_addr  = 10'($urandom);
    jtag_wdata = $urandom;
  endtask

  // A JTAG access raised a few cycles before or after an APB transfer starts.
  // The two never share a cycle, so each sees only its own register.
  task automatic jtag_meets_apb(int offset);
    logic [31:0] rdata;
    logic        err;
    int          jtag_target;
    int          apb_target;
    bit          jtag_write_op;
    jtag_target   = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
    apb_target    = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
    jtag_write_op = 1'($urandom);
    if ($urandom_range(0, 4) == 0) jtag_target = $urandom_range(0, 'h3FF) & 'hFFC;
    if (jtag_target == 'h004) jtag_write_op = 1'b0;
    fork
      begin
        repeat (offset < 0 ? -offset : 0) begin
          @(posedge clk);
          #1;
        end
        if ($urandom_range(0, 1) == 0) apb(12'(apb_target), 1'b0, $urandom, 4'($urandom), 1'b0,
                                            rdata, err);
        else apb(12'(apb_target), 1'b1, $urandom, 4'hF, 1'b0, rdata, err);
      end
      begin
        repeat (offset > 0 ? offset : 0) begin
          @(posedge clk);
          #1;
        end
        jtag_access(jtag_write_op, 12'(jtag_target), $urandom & 32'hFFFF_FFFE);
      end
    join
    @(posedge clk);
    #1;
    check_prog("after JTAG and APB");
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0: return 12'($urandom);
      1: return 12'($urandom) & 12'h3FC;
      2: return {$urandom_range(0, 15), 2'b00} + 12'h000;
      3: return 12'h004;
      4: return 12'h000;
      5: return CFG.mfg ? 12'h300 + 12'($urandom_range(0, 15) * 4) : 12'h004;
      default: return 12'(rw_addresses[$urandom_range(0, rw_addresses.size()-1)]);
    endcase
  endfunction

  initial begin
    logic [31:0] rdata;
    logic err;
    int a;
    jtag_valid = 1'b0;
    jtag_write = 1'b0;
    jtag_addr  = '0;
    jtag_wdata = '0;
    done = 1'b0;
    errors = 0;
    checks = 0;

    // Register table
    for (int addr = 0; addr < 'h1000; addr += 4) if (is_rw(CFG, addr)) rw_addresses.push_back(addr);

    // Reset with an access phase pending, then a write in the first cycle after release
    idle();
    rst_n = 1'b0;
    reset_seq();
    reset_model();
    #1;
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr  = A_SHIFT;
    apb_req.pwdata = $urandom;
    apb_req.pstrb  = 4'hF;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    repeat (3) begin
      @(posedge clk);
      #3;
      check(apb_rsp.pready === 1'b0, "pready high in reset");
      check(apb_rsp.pslverr === 1'b0, "pslverr high in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle();
    write(A_SHIFT, $urandom, 4'hF);
    read_check(A_SHIFT);
    read_check(A_STATUS);

    // Reset values
    reset_pulse(2);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int addr = 0; addr < 'h340; addr += 4) read_check(12'(addr));

    // Setup phase in reset, access phase in the first cycle after release
    reset_pulse(2);
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b0;
    apb_req.paddr  = A_ID;
    apb_req.pstrb  = 4'h0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    apb(A_ID, 1'b0, '0, 4'h0, 1'b1, rdata, err);
    reset_pulse(1);
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr  = 12'h024;
    apb_req.pwdata = 32'h5A5A_C3C3;
    apb_req.pstrb  = 4'hF;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    apb(12'h024, 1'b1, 32'h5A5A_C3C3, 4'hF, 1'b1, rdata, err);
    read_check(12'h024);

    // POST done
    set_busy(1'b0, 1'b1);
    status.post_pending = 1'b0;

    // Every address: decode and read data
    for (int addr = 0; addr < 'h1000; addr += 4) read_check(12'(addr));
    for (int i = 0; i < 64; i++) read_check(12'($urandom) | 12'($urandom_range(1, 3)));

    // Every register written and read back
    foreach (rw_addresses[i]) begin
      if (rw_addresses[i] != 'h000) write(12'(rw_addresses[i]), $urandom, 4'hF);
    end
    foreach (rw_addresses[i]) read_check(12'(rw_addresses[i]));

    // Byte strobes
    foreach (rw_addresses[i]) begin
      if (rw_addresses[i] != 'h000) begin
        for (int strb = 0; strb < 16; strb++) begin
          write(12'(rw_addresses[i]), $urandom, 4'(strb));
          read_check(12'(rw_addresses[i]));
        end
      end
    end
    for (int strb = 0; strb < 16; strb++) begin
      write(A_CTRL, $urandom & 32'hFFFF_FFFE, 4'(strb));
      read_check(A_CTRL);
    end

    // Writes to unmapped and read-only addresses
    for (int i = 0; i < 200; i++) begin
      a = $urandom_range(0, 'hFFF);
      if (!is_rw(CFG, a)) write(12'(a), $urandom, 4'($urandom));
    end
    write(A_ID, $urandom, 4'hF);
    read_check(A_ID);

    // Locked while busy
    set_busy(1'b1, 1'b0);
    foreach (rw_addresses[i]) write(12'(rw_addresses[i]), $urandom, 4'hF);
    write(A_STATUS, 32'hFFFF_FFFF, 4'hF);
    write(A_ID, $urandom, 4'hF);
    write(A_CTRL, 32'h0000_0007, 4'hF);
    write(A_CTRL, 32'h0000_0006, 4'hF);
    read_check(A_CTRL);
    write(A_CTRL, 32'h0000_0000, 4'hF);
    read_check(A_CTRL);
    for (int i = 0; i < 40; i++)
    read_check(12'(rw_addresses[$urandom_range(0, rw_addresses.size()-1)]));

    // START refused while a higher source is pending, then accepted
    set_busy(1'b0, 1'b0);
    write(A_CTRL, 32'h0000_0007, 4'hF);
    read_check(A_CTRL);
    set_busy(1'b0, 1'b1);
    write(A_CTRL, 32'h0000_0001, 4'hE);
    write(A_CTRL, 32'h0000_0003, 4'hF);
    check(busy === 1'b1, "start not taken");
    read_check(A_CTRL);
    write(A_SHIFT, $urandom, 4'hF);
    set_busy(1'b0, 1'b1);
    write(A_CTRL, 32'h0000_0005, 4'h1);
    read_check(A_CTRL);

    // Write-one-to-clear bits of STATUS
    set_busy(1'b0, 1'b0);
    for (int i = 0; i < 64; i++) begin
      status = lb_status_t'({$urandom, $urandom});
      status.busy = 1'b0;
      read_check(A_STATUS);
      write(A_STATUS, $urandom, 4'($urandom));
    end
    write(A_STATUS, 32'h0000_0082, 4'h1);
    write(A_STATUS, 32'h0000_0082, 4'hE);
    write(A_STATUS, 32'hFFFF_FF7D, 4'hF);

    // Random traffic with busy, refusals and resets in mid-traffic
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      case ($urandom_range(
          0, 19
      ))
        0: set_busy(1'b1, 1'b0);
        1, 2: set_busy(1'b0, 1'($urandom));
        3: begin
          status = lb_status_t'({$urandom, $urandom});
          status.busy = busy;
        end
        default: ;
      endcase
      if (i % 997 == 500) begin
        apb_req.psel    = 1'b1;
        apb_req.penable = 1'b0;
        apb_req.pwrite  = 1'b1;
        apb_req.paddr   = random_address();
        apb_req.pwdata  = $urandom;
        apb_req.pstrb   = 4'hF;
        @(posedge clk);
        #1;
        apb_req.penable = 1'b1;
        #1;
        reset_pulse($urandom_range(1, 3));
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        idle();
      end
      if ($urandom_range(0, 3) == 0) begin
        apb(random_address(), 1'b1, $urandom | 32'($urandom_range(0, 1)), 4'($urandom), 1'b0, rdata,
            err);
      end else if ($urandom_range(0, 1) == 0) begin
        apb(random_address(), 1'b1, $urandom, 4'hF, 1'b0, rdata, err);
      end else begin
        apb(random_address(), 1'b0, $urandom, 4'($urandom), 1'b0, rdata, err);
      end
      repeat ($urandom_range(
          0, 2
      )) begin
        @(posedge clk);
        #1;
      end
    end

    // JTAG accesses around APB transfers, in every cycle offset
    set_busy(1'b0, 1'b0);
    for (int i = 0; i < 300; i++) jtag_meets_apb(i % 7 - 3);

    done = 1'b1;
  end

endmodule
