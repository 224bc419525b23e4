// Repair chain and fuse controller: power-up load, FUSE_LOAD, FUSE_PROGRAM and REPAIR_APPLY.
module amb_repair_ctrl
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Accepted commands
    input  logic                               cmd_apply,
    input  logic                               cmd_program,
    input  logic                               cmd_load,
    // Status
    output logic                               busy,
    output logic                               load_done,
    output amb_fuse_state_e                    fuse_state,
    output amb_fuse_err_e                      fuse_err,
    output logic            [FUSE_ENTRY_W-1:0] fuse_records,
    output logic                               fuse_programmed,
    output logic            [            31:0] load_cycles,
    output logic                               evt_fuse_err,
    output logic                               fuse_verify_valid,
    output logic            [ FUSE_ADDR_W-1:0] fuse_verify_addr,
    // Chain
    output logic                               chain_shift,
    output logic                               chain_in,
    input  logic                               chain_out_valid,
    input  logic                               chain_out,
    output logic                               chain_capture,
    output logic                               chain_apply,
    // Fuse array
    output logic                               fuse_req_valid,
    input  logic                               fuse_req_ready,
    output logic                               fuse_req_write,
    output logic            [ FUSE_ADDR_W-1:0] fuse_req_addr,
    output logic            [            31:0] fuse_req_wdata,
    input  logic                               fuse_rsp_valid,
    input  logic            [            31:0] fuse_rsp_rdata
);

  localparam int Entries = int'(cfg_entries(CFG));
  localparam int ChainW = int'(cfg_chain_w(CFG));
  localparam int EntrySlots = (Entries > 0) ? Entries : 1;
  localparam int unsigned FuseDepth = 4;  // fuse requests in flight
  localparam int unsigned BitDepth = 32;  // chain bits circulating while programming
  localparam int unsigned EntryCntW = FUSE_ENTRY_W + 1;
  localparam int unsigned ChainCntW = clog2u(int'(ChainW) + BitDepth + 1) + 1;

  // ENTRY WIDTH TABLE
  // Value width of every chain entry in stream order: collar N-1 first, then rows, columns and
  // words of each collar.
  typedef logic [EntrySlots-1:0][4:0] width_table_t;

  // Only the shape table of the configuration is read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic width_table_t entry_widths(input amb_cfg_t cfg);
    width_table_t widths;
    int e;
    widths = '0;
    e = 0;
    for (int c = int'(cfg.num_collars) - 1; c >= 0; c--) begin
      for (int k = 0; k < int'(cfg.shape[c].spare_rows); k++) begin
        widths[e] = 5'(shape_row_idx_w(cfg.shape[c]));
        e++;
      end
      for (int k = 0; k < int'(cfg.shape[c].spare_cols); k++) begin
        widths[e] = 5'(shape_io_idx_w(cfg.shape[c]));
        e++;
      end
      for (int k = 0; k < int'(cfg.shape[c].spare_words); k++) begin
        widths[e] = 5'(shape_addr_w(cfg.shape[c]));
        e++;
      end
    end
    return widths;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam width_table_t EntryWidth = entry_widths(CFG);

  function automatic logic [4:0] width_of(input logic [EntryCntW-1:0] index);
    logic [4:0] width;
    width = '0;
    for (int e = 0; e < Entries; e++) begin
      if (int'(index) == e) width = EntryWidth[e];
    end
    return width;
  endfunction

  // OPERATION STATE
  typedef enum logic [1:0] {
    OP_IDLE    = 2'd0,
    OP_LOAD    = 2'd1,
    OP_PROGRAM = 2'd2,
    OP_APPLY   = 2'd3
  } op_e;

  op_e  op_q;
  logic start_load;
  logic start_program;
  logic start_apply;
  logic load_active;
  logic program_active;
  logic load_end;
  logic program_end;
  logic apply_end;
  logic apply_step_q;

  assign start_load = (op_q == OP_IDLE) && cmd_load;
  assign start_program = (op_q == OP_IDLE) && cmd_program && !cmd_load;
  assign start_apply = (op_q == OP_IDLE) && cmd_apply && !cmd_load && !cmd_program;
  assign load_active = op_q == OP_LOAD;
  assign program_active = op_q == OP_PROGRAM;
  assign apply_end = (op_q == OP_APPLY) && apply_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= OP_LOAD;
    end else if (start_load) begin
      op_q <= OP_LOAD;
    end else if (start_program) begin
      op_q <= OP_PROGRAM;
    end else if (start_apply) begin
      op_q <= OP_APPLY;
    end else if (load_end || program_end || apply_end) begin
      op_q <= OP_IDLE;
    end
  end

  // Apply: capture, then apply one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apply_step_q <= 1'b0;
    else if (start_apply) apply_step_q <= 1'b0;
    else if (op_q == OP_APPLY) apply_step_q <= 1'b1;
  end

  // FUSE PORT
  logic op_valid;
  logic op_ready;
  logic op_write;
  logic [FUSE_ADDR_W-1:0] op_addr;
  logic [31:0] op_wdata;
  logic rd_valid;
  logic rd_pop;
  logic [31:0] rd_data;
  logic fuse_idle;
  logic load_read;
  logic [FUSE_ADDR_W-1:0] load_read_addr;
  logic load_pop;
  logic program_op_valid;
  logic program_op_write;
  logic [FUSE_ADDR_W-1:0] program_op_addr;
  logic [31:0] program_op_wdata;
  logic program_pop;

  assign op_valid = program_op_valid || load_read;
  assign op_write = program_op_write;
  assign op_addr  = program_op_valid ? program_op_addr : load_read_addr;
  assign op_wdata = program_op_wdata;
  assign rd_pop   = load_pop || program_pop;

  amb_fuse_ctrl #(
      .DEPTH(FuseDepth)
  ) u_fuse_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_write      (op_write),
      .op_addr       (op_addr),
      .op_wdata      (op_wdata),
      .rd_valid      (rd_valid),
      .rd_pop        (rd_pop),
      .rd_data       (rd_data),
      .idle          (fuse_idle),
      .fuse_req_valid(fuse_req_valid),
      .fuse_req_ready(fuse_req_ready),
      .fuse_req_write(fuse_req_write),
      .fuse_req_addr (fuse_req_addr),
      .fuse_req_wdata(fuse_req_wdata),
      .fuse_rsp_valid(fuse_rsp_valid),
      .fuse_rsp_rdata(fuse_rsp_rdata)
  );

  // CHAIN COUNTERS
  // Every pushed bit comes back out of collar N-1, so equal counts mean the chain has drained.
  logic push;
  logic push_bit;
  logic [ChainCntW-1:0] pushed_q;
  logic [ChainCntW-1:0] received_q;
  logic drained;
  logic chain_restart;
  logic load_expand;
  logic load_bit;
  logic feed;
  logic filler;
  logic program_bit;

  assign push = load_expand || feed || filler;
  assign push_bit = load_active ? load_bit : program_bit;
  assign drained = pushed_q == received_q;
  assign chain_restart = start_load || start_program;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      received_q <= '0;
      chain_shift <= 1'b0;
      chain_in <= 1'b0;
    end else begin
      chain_shift <= push;
      chain_in <= push && push_bit;
      if (chain_restart) begin
        pushed_q   <= '0;
        received_q <= '0;
      end else begin
        pushed_q   <= pushed_q + ChainCntW'(push);
        received_q <= received_q + ChainCntW'(chain_out_valid);
      end
    end
  end

  // ENTRY WALK
  // Shared by the load, which expands records into the stream, and by programming, which
  // compresses the stream into records. Bit 0 of an entry is its valid bit.
  logic [EntryCntW-1:0] entry_q;
  logic [4:0] bit_q;
  logic [4:0] width_q;
  logic entry_step;
  logic entry_last_bit;
  logic walk_done;

  assign entry_step = load_expand || feed;
  assign entry_last_bit = bit_q == width_q;
  assign walk_done = int'(entry_q) >= Entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      bit_q   <= '0;
      width_q <= width_of('0);
    end else if (chain_restart) begin
      entry_q <= '0;
      bit_q   <= '0;
      width_q <= width_of('0);
    end else if (entry_step) begin
      if (entry_last_bit) begin
        entry_q <= entry_q + 1'b1;
        bit_q   <= '0;
        width_q <= width_of(entry_q + 1'b1);
      end else begin
        bit_q <= bit_q + 1'b1;
      end
    end
  end

  // LOAD
  logic load_apply;
  logic load_blank;
  amb_fuse_err_e load_err;
  logic [FUSE_ENTRY_W-1:0] load_records;
  logic [EntryCntW-1:0] rec_entry;
  logic [4:0] rec_width;

  assign rec_width = width_of(rec_entry);

  amb_fuse_load #(
      .CFG(CFG)
  ) u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_load),
      .active     (load_active),
      .read       (load_read),
      .read_addr  (load_read_addr),
      .read_ready (op_ready && !program_op_valid),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .pop        (load_pop),
      .fuse_idle  (fuse_idle),
      .entry      (entry_q),
      .bit_index  (bit_q),
      .last_bit   (entry_last_bit),
      .walk_done  (walk_done),
      .rec_entry  (rec_entry),
      .rec_width  (rec_width),
      .expand     (load_expand),
      .push_bit   (load_bit),
      .drained    (drained),
      .chain_shift(chain_shift),
      .chain_apply(chain_apply),
      .apply      (load_apply),
      .done       (load_end),
      .blank      (load_blank),
      .err        (load_err),
      .records    (load_records)
  );

  // PROGRAMMING
  logic program_capture;
  amb_fuse_err_e program_err;
  logic [FUSE_ENTRY_W-1:0] program_records;

  amb_fuse_program #(
      .CFG       (CFG),
      .FUSE_DEPTH(FuseDepth),
      .RING_DEPTH(BitDepth)
  ) u_program (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_program),
      .active         (program_active),
      .op_valid       (program_op_valid),
      .op_ready       (op_ready),
      .op_write       (program_op_write),
      .op_addr        (program_op_addr),
      .op_wdata       (program_op_wdata),
      .rd_valid       (rd_valid),
      .rd_data        (rd_data),
      .pop            (program_pop),
      .fuse_idle      (fuse_idle),
      .entry          (entry_q[FUSE_ENTRY_W-1:0]),
      .bit_index      (bit_q),
      .last_bit       (entry_last_bit),
      .capture        (program_capture),
      .feed           (feed),
      .filler         (filler),
      .push_bit       (program_bit),
      .chain_out_valid(chain_out_valid),
      .chain_out      (chain_out),
      .chain_shift    (chain_shift),
      .drained        (drained),
      .nothing_back   (received_q == '0),
      .done           (program_end),
      .err            (program_err),
      .records        (program_records),
      .verify_valid   (fuse_verify_valid),
      .verify_addr    (fuse_verify_addr)
  );

  // CHAIN STROBES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_capture <= 1'b0;
      chain_apply   <= 1'b0;
    end else begin
      chain_capture <= start_apply || program_capture;
      chain_apply   <= load_apply || ((op_q == OP_APPLY) && !apply_step_q);
    end
  end

  // STATUS
  logic [31:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_done <= 1'b0;
      fuse_state <= FUSE_LOADING;
      fuse_err <= FUSE_ERR_NONE;
      fuse_records <= '0;
      fuse_programmed <= 1'b0;
      load_cycles <= '0;
      evt_fuse_err <= 1'b0;
      cycle_q <= '0;
    end else begin
      evt_fuse_err <= 1'b0;
      if (start_load) begin
        load_done <= 1'b0;
        fuse_state <= FUSE_LOADING;
        cycle_q <= '0;
      end else if (load_active) begin
        cycle_q <= cycle_q + 1'b1;
      end
      if (load_end) begin
        load_done <= 1'b1;
        load_cycles <= cycle_q + 1'b1;
        fuse_err <= load_err;
        fuse_records <= load_records;
        if (load_blank) begin
          fuse_state <= FUSE_BLANK;
        end else if (load_err != FUSE_ERR_NONE) begin
          fuse_state   <= FUSE_CORRUPT;
          evt_fuse_err <= 1'b1;
        end else begin
          fuse_state <= FUSE_APPLIED;
        end
      end
      if (program_end) begin
        fuse_err <= program_err;
        fuse_records <= program_records;
        if (program_err != FUSE_ERR_NONE) evt_fuse_err <= 1'b1;
        else fuse_programmed <= 1'b1;
      end
    end
  end

  assign busy = op_q != OP_IDLE;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_apply_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_apply |-> drained && !chain_shift);
  a_strobes_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chain_apply && chain_capture) && !(chain_capture && chain_shift));
  a_out_was_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) chain_out_valid |-> pushed_q != received_q);
  a_push_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load_expand, feed, filler}));
  a_one_fuse_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(program_op_valid && load_read) && !(program_pop && load_pop));
  a_commands_when_idle :
  assume property (@(posedge clk) disable iff (!rst_n)
      (cmd_apply || cmd_program || cmd_load) |-> !busy);
  a_one_command :
  assume property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cmd_apply, cmd_program, cmd_load}
  ));
  a_load_cycle_budget :
  assert property (@(posedge clk) disable iff (!rst_n) load_active |-> cycle_q < 32'd65536);
  a_fuse_idle_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) (load_end || program_end) |-> fuse_idle);
  a_programming_never_applies :
  assert property (@(posedge clk) disable iff (!rst_n) program_active |-> !chain_apply);
  /* verilator lint_on SYNCASYNCNET */

endmodule
