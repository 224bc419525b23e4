// Reference SECDED code for the collar benches, written from the code definition.
package amb_ecc_ref_pkg;
  import amb_pkg::*;

  // The column of data bit i is the table value, check bit j has the unit column, and the
  // syndrome is the XOR of the columns of the stored ones.
  class amb_ecc_ref #(
      parameter amb_ecc_e ECC = ECC_D16,
      parameter int unsigned LANES = 1
  );
    localparam int unsigned D = ecc_data_w(ECC);
    localparam int unsigned N = D + ecc_check_w(ECC);

    typedef struct {
      logic [LANES*D-1:0] data;
      logic corrected;
      logic uncorrectable;
      int unsigned lane;  // lowest lane of the reported class
      logic [ECC_SYN_W-1:0] syndrome;
    } decoded_t;

    static function logic [ECC_SYN_W-1:0] column(int unsigned i);
      if (i >= D) return ECC_SYN_W'(1) << (i - D);
      case (ECC)
        ECC_D16: return ECC_SYN_W'(amb_ecc_pkg::ECC_H16[i%16]);
        ECC_D32: return ECC_SYN_W'(amb_ecc_pkg::ECC_H32[i%32]);
        ECC_D64: return ECC_SYN_W'(amb_ecc_pkg::ECC_H64[i%64]);
        default: return ECC_SYN_W'(amb_ecc_pkg::ECC_H128[i%128]);
      endcase
    endfunction

    static function logic [ECC_SYN_W-1:0] syndrome(logic [N-1:0] stored);
      logic [ECC_SYN_W-1:0] value;
      value = '0;
      for (int i = 0; i < int'(N); i++) if (stored[i]) value ^= column(i);
      return value;
    endfunction

    static function logic [LANES*N-1:0] encode(logic [LANES*D-1:0] data);
      logic [LANES*N-1:0] word;
      logic [N-1:0] lane;
      for (int l = 0; l < int'(LANES); l++) begin
        lane = N'(data[l*D+:D]);
        lane |= N'(syndrome(lane)) << D;
        word[l*N+:N] = lane;
      end
      return word;
    endfunction

    static function decoded_t decode(logic [LANES*N-1:0] word);
      decoded_t result;
      logic [N-1:0] lane;
      logic [ECC_SYN_W-1:0] value;
      logic found;
      logic [LANES-1:0] ce;
      logic [LANES-1:0] ue;
      logic [LANES-1:0][ECC_SYN_W-1:0] values;
      result = '{default: '0};
      for (int l = 0; l < int'(LANES); l++) begin
        lane  = word[l*N+:N];
        value = syndrome(lane);
        found = 1'b0;
        for (int i = 0; i < int'(N); i++) begin
          if (!found && (value != '0) && (column(i) == value)) begin
            lane[i] = !lane[i];
            found   = 1'b1;
          end
        end
        ce[l] = found;
        ue[l] = (value != '0) && !found;
        values[l] = value;
        result.data[l*D+:D] = lane[D-1:0];
      end
      result.corrected = |ce;
      result.uncorrectable = |ue;
      for (int l = int'(LANES) - 1; l >= 0; l--) begin
        if (result.uncorrectable ? ue[l] : ce[l]) begin
          result.lane = l;
          result.syndrome = values[l];
        end
      end
      return result;
    endfunction

    // The word with its correctable lanes corrected and the others as read
    static function logic [LANES*N-1:0] fix(logic [LANES*N-1:0] word);
      logic [  LANES*N-1:0] fixed;
      logic [ECC_SYN_W-1:0] value;
      fixed = word;
      for (int l = 0; l < int'(LANES); l++) begin
        value = syndrome(word[l*N+:N]);
        for (int i = 0; i < int'(N); i++) begin
          if ((value != '0) && (column(i) == value)) fixed[l*N+i] = !fixed[l*N+i];
        end
      end
      return fixed;
    endfunction
  endclass

endpackage
