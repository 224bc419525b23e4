// Functional port layout of the layout build, printed by slang at elaboration for the Icarus bench.
module port_layout;
  import amb_pkg::*;

  localparam amb_cfg_t CFG = amb_build(BUILD_LAYOUT);

  // Bit of one response field, found by setting it alone
  function automatic int rsp_bit(input int field);
    amb_func_rsp_t rsp;
    rsp = '0;
    case (field)
      0: rsp.rd_ready = 1'b1;
      1: rsp.wr_ready = 1'b1;
      default: rsp.rd_valid = 1'b1;
    endcase
    for (int i = 0; i < $bits(rsp); i++) if (rsp[i]) return i;
    return -1;
  endfunction

  $info("PORT-LAYOUT N=%0d REQ_W=%0d RSP_W=%0d RSP_RD_READY=%0d RSP_WR_READY=%0d RSP_RD_VALID=%0d",
        CFG.num_collars, $bits(amb_func_req_t), $bits(amb_func_rsp_t), rsp_bit(0), rsp_bit(1),
        rsp_bit(2));

endmodule
