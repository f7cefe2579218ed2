module phk_dual_select #(
    parameter int unsigned DATA_BITS = 8,
    localparam int unsigned CODE_W = DATA_BITS + phk_pkg::secded_check_w(DATA_BITS)
) (
    input  logic [   CODE_W-1:0] code_a,
    input  logic [   CODE_W-1:0] code_b,
    output logic [DATA_BITS-1:0] data,
    output logic [   CODE_W-1:0] code_fixed,
    output logic                 corrected,
    output logic                 corrected_any,
    output logic                 repaired,
    output logic                 failed
);

  logic [DATA_BITS-1:0] data_a;
  logic [DATA_BITS-1:0] data_b;
  logic [   CODE_W-1:0] fixed_a;
  logic [   CODE_W-1:0] fixed_b;
  logic                 single_a;
  logic                 single_b;
  logic                 double_a;
  logic                 double_b;
  logic                 use_b;

  phk_secded_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_dec_a (
      .code      (code_a),
      .data      (data_a),
      .code_fixed(fixed_a),
      .single_err(single_a),
      .double_err(double_a)
  );

  phk_secded_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_dec_b (
      .code      (code_b),
      .data      (data_b),
      .code_fixed(fixed_b),
      .single_err(single_b),
      .double_err(double_b)
  );

  // copy a unless it is uncorrectable and b is not
  assign use_b      = double_a && !double_b;
  assign data       = use_b ? data_b : data_a;
  assign code_fixed = use_b ? fixed_b : fixed_a;
  assign corrected  = use_b ? single_b : single_a;
  assign corrected_any = single_a || single_b;
  assign repaired   = double_a != double_b;
  assign failed     = double_a && double_b;

endmodule
