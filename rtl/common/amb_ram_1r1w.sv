// Simple dual-port RAM wrapper with one write port, one read port and a registered read.
module amb_ram_1r1w #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 64,
    parameter  bit          ALLOW_MACROS = 1'b1,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic             rd_valid,
    output logic [WIDTH-1:0] rd_data
);

  // MACRO SELECTION
  // AMB_RAM_MACROS is set by the layout flow, which refuses arrays over 4,096 bits. Smaller arrays
  // stay in flops there too, and so does an instance with ALLOW_MACROS low. rd_data is meaningful
  // only with rd_valid.
  localparam int unsigned FlopLimit = 4096;
`ifdef AMB_RAM_MACROS
  localparam bit PlatformMacros = 1'b1;
`else
  localparam bit PlatformMacros = 1'b0;
`endif
  localparam bit UseMacros = PlatformMacros && ALLOW_MACROS && (WIDTH * DEPTH) > FlopLimit;

  // READ VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= rd_en;
    end
  end

  if (UseMacros) begin : g_macro
    // PLATFORM MACROS
    // Register-file macros sit side by side for the width, and depths above 128 are banked on the
    // high address bits. The macro is taken to read the old word when one address is read and
    // written in the same cycle, as the behavioural array does, because its Liberty view leaves
    // that case open.
    localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH == 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Banks = (DEPTH > MacroDepth) ? DEPTH / MacroDepth : 1;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [PaddedW-1:0] wr_padded;
    logic [PaddedW-1:0] wr_mask;
    logic [MacroAddrW-1:0] macro_wr_addr;
    logic [MacroAddrW-1:0] macro_rd_addr;
    logic [Banks-1:0] bank_wr_en;
    logic [Banks-1:0] bank_rd_en;
    logic [Banks-1:0][PaddedW-1:0] bank_rd_data;
    logic [BankW-1:0] rd_bank_q;

    assign wr_padded = PaddedW'(wr_data);
    assign wr_mask   = PaddedW'({WIDTH{1'b1}});

    // Bank decode
    if (Banks > 1) begin : g_banked
      assign macro_wr_addr = wr_addr[MacroAddrW-1:0];
      assign macro_rd_addr = rd_addr[MacroAddrW-1:0];

      always_comb begin
        bank_wr_en = '0;
        bank_rd_en = '0;
        bank_wr_en[wr_addr[AddrW-1:MacroAddrW]] = wr_en;
        bank_rd_en[rd_addr[AddrW-1:MacroAddrW]] = rd_en;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_bank_q <= '0;
        end else if (rd_en) begin
          rd_bank_q <= rd_addr[AddrW-1:MacroAddrW];
        end
      end
    end else begin : g_single
      assign macro_wr_addr = MacroAddrW'(wr_addr);
      assign macro_rd_addr = MacroAddrW'(rd_addr);
      assign bank_wr_en = wr_en;
      assign bank_rd_en = rd_en;
      assign rd_bank_q = '0;
    end

    // Macro array
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar column = 0; column < Columns; column++) begin : g_column
        localparam int unsigned Low = column * MacroWidth;

        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (bank_rd_en[bank]),
              .wen_in   (bank_wr_en[bank]),
              .raddr_in (macro_rd_addr),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_padded[Low+:MacroWidth]),
              .wmask_in (wr_mask[Low+:MacroWidth]),
              .rdata_out(bank_rd_data[bank][Low+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (bank_rd_en[bank]),
              .wen_in   (bank_wr_en[bank]),
              .raddr_in (macro_rd_addr),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_padded[Low+:MacroWidth]),
              .wmask_in (wr_mask[Low+:MacroWidth]),
              .rdata_out(bank_rd_data[bank][Low+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (bank_rd_en[bank]),
              .wen_in   (bank_wr_en[bank]),
              .raddr_in (macro_rd_addr),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_padded[Low+:MacroWidth]),
              .wmask_in (wr_mask[Low+:MacroWidth]),
              .rdata_out(bank_rd_data[bank][Low+:MacroWidth])
          );
        end
      end
    end

    // Read select
    // The last column's macro is wider than what is left of the word, so its top bits go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rd_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    assign rd_padded = bank_rd_data[rd_bank_q];
    assign rd_data   = rd_padded[WIDTH-1:0];

    initial begin
      assert (DEPTH == MacroDepth || DEPTH % MacroDepth == 0)
      else $fatal(1, "amb_ram_1r1w: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end
  end else begin : g_flops
    // BEHAVIOURAL ARRAY
    // A read of the address written in the same cycle returns the old word.
    logic [WIDTH-1:0] array[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        array[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= array[rd_addr];
      end
    end
  end

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "amb_ram_1r1w: depth must be a power of two");
  end

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < DEPTH);
  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < DEPTH);
  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));

endmodule
