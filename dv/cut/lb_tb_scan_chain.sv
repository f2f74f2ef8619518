// One scan chain of lb_tb_scan_ff cells, cell 0 next to the scan input
module lb_tb_scan_chain #(
    parameter int unsigned LENGTH = 256,
    parameter logic [LENGTH-1:0] RESET_VALUE = '0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              se,
    input  logic              so_gate,
    input  logic              si,
    input  logic [LENGTH-1:0] d,
    output logic [LENGTH-1:0] q,
    output logic [LENGTH-1:0] func_q,
    output logic              so
);

  logic [LENGTH:0] scan_path;

  assign scan_path[0] = si;

  for (genvar i = 0; i < LENGTH; i++) begin : gen_cell
    lb_tb_scan_ff #(
        .RESET_VALUE(RESET_VALUE[i])
    ) u_ff (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (d[i]),
        .si   (scan_path[i]),
        .se   (se),
        .q    (scan_path[i+1])
    );
  end

  assign q = scan_path[LENGTH:1];
  assign so = scan_path[LENGTH];

  // Scan-output gating holds the logic inputs still while the chain shifts
  assign func_q = q & ~{LENGTH{so_gate}};

endmodule
