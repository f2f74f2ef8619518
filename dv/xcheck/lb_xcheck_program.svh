// Program of the 4-state run: the default program with the longest capture and holding on

  localparam int unsigned XCHECK_LEN = 256;
  localparam int unsigned XCHECK_DIV = 4;
  localparam int unsigned XCHECK_WINDOW = 28;
  localparam int unsigned XCHECK_PULSES = 4;
  localparam int unsigned XCHECK_PATTERNS = 3;
  localparam int unsigned XCHECK_INTERVALS = 2;
  localparam int unsigned XCHECK_DENSITY = 8;
