module phk_egress_landing_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic           [   VC_W-1:0] in_vc,
    input  flit_t                        in_flit,
    output logic                         in_credit_valid,
    output logic           [   VC_W-1:0] in_credit_vc,
    output logic           [NUM_VCS-1:0] front_valid,
    output landing_entry_t [NUM_VCS-1:0] front,
    output logic           [NUM_VCS-1:0] second_valid,
    output landing_entry_t [NUM_VCS-1:0] second,
    output logic           [NUM_VCS-1:0] third_valid,
    output landing_entry_t [NUM_VCS-1:0] third,
    input  logic                         pop_valid,
    input  logic           [   VC_W-1:0] pop_vc,
    output logic                         arrival_head,
    output logic           [   VC_W-1:0] arrival_vc,
    output landing_entry_t               arrival,
    output payload_code_t                arrival_payload,
    output payload_code_t                popped_payload,
    output logic                         ecc_corrected,
    output logic                         ecc_uncorrected,
    output logic                         hdr_repaired,
    output logic                         ram_corrected,
    output logic                         ram_uncorrected,
    output logic                         ram_repaired,
    output logic           [   VC_W-1:0] ram_vc,
    output logic                         payload_corrected,
    output logic                         payload_uncorrected,
    output logic           [   VC_W-1:0] payload_vc
);

  phk_link_if from_router ();
  phk_egress_heads_if heads ();

  assign front_valid = heads.front_valid;
  assign front = heads.front;
  assign second_valid = heads.second_valid;
  assign third_valid = heads.third_valid;
  assign third = heads.third;
  assign second = heads.second;
  assign arrival_head = heads.arrival_head;
  assign arrival_vc = heads.arrival_vc;
  assign arrival = heads.arrival;

  assign from_router.valid = in_valid;
  assign from_router.vc = in_vc;
  assign from_router.flit = in_flit;
  assign in_credit_valid = from_router.credit_valid;
  assign in_credit_vc = from_router.credit_vc;

  phk_egress_landing u_landing (
      .clk                (clk),
      .rst_n              (rst_n),
      .from_router        (from_router),
      .heads              (heads),
      .pop_valid          (pop_valid),
      .pop_vc             (pop_vc),
      .arrival_payload    (arrival_payload),
      .popped_payload     (popped_payload),
      .ecc_corrected      (ecc_corrected),
      .ecc_uncorrected    (ecc_uncorrected),
      .hdr_repaired       (hdr_repaired),
      .ram_corrected      (ram_corrected),
      .ram_uncorrected    (ram_uncorrected),
      .ram_repaired       (ram_repaired),
      .ram_vc             (ram_vc),
      .payload_corrected  (payload_corrected),
      .payload_uncorrected(payload_uncorrected),
      .payload_vc         (payload_vc)
  );

endmodule
