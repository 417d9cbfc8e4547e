// =============================================================================
// alm_tp_address.sv : butterfly lanes to bank addresses
// =============================================================================

module alm_tp_address
  import alm_pkg::*;
  import alm_tp_pkg::*;
#(
    localparam int BankW = $clog2(TP_BANKS)
) (
    input  logic                                        valid,
    input  logic      [   TP_ADDR_W-1:0]                base_addr,
    input  logic      [       BankW-1:0]                base_bank,
    input  tp_radix_t                                   radix,
    input  logic      [TP_RADIX_MAX-1:0][TP_ADDR_W-1:0] offset,
    output logic      [    TP_BANKS-1:0]                bank_en,
    output logic      [    TP_BANKS-1:0][TP_ADDR_W-1:0] bank_addr
);

  logic [BankW-1:0] lanes;

  always_comb begin
    unique case (radix)
      TP_RADIX_2: lanes = 3'd2;
      TP_RADIX_3: lanes = 3'd3;
      TP_RADIX_4: lanes = 3'd4;
      default:    lanes = 3'd5;
    endcase
  end

  // Lane m lies in bank (base_bank + m) mod 5
  always_comb begin
    for (int k = 0; k < TP_BANKS; k++) begin
      logic [BankW-1:0] lane;
      lane         = (BankW'(k) >= base_bank) ? BankW'(k) - base_bank
                                              : BankW'(k) + BankW'(TP_BANKS) - base_bank;
      bank_en[k] = valid && lane < lanes;
      bank_addr[k] = base_addr;
      for (int m = 0; m < TP_RADIX_MAX; m++) begin
        if (lane == BankW'(m)) bank_addr[k] = base_addr + offset[m];
      end
    end
  end

endmodule
