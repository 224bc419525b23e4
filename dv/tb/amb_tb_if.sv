// Top-level pins of the subsystem as the testbench drivers see them.
interface amb_tb_if;
  import amb_pkg::*;

  // CLOCKS AND RESETS
  logic clk;
  logic rst_n;
  logic tck;
  logic trst_n;
  longint unsigned cycle;  // core clock rising edges since time 0
  int unsigned tck_half_ps;  // free-running TCK half period
  bit bitbang;  // TCK, TMS, TDI and TRST come from the remote_bitbang server

  // TAP
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  int unsigned tdo_idle_high;  // rising TCK edges with TDO high outside a shift state

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Interrupt and key-on
  logic irq;
  logic keyon_req;
  logic keyon_done;
  logic keyon_pass;

  // Functional ports, sized for the largest build
  amb_func_req_t func_req[MAX_COLLARS];
  amb_func_rsp_t func_rsp[MAX_COLLARS];

endinterface
