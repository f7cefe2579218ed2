interface phk_egress_heads_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // front three entries of every landing vc
  logic           [NUM_VCS-1:0] front_valid;
  landing_entry_t [NUM_VCS-1:0] front;
  logic           [NUM_VCS-1:0] second_valid;
  landing_entry_t [NUM_VCS-1:0] second;
  logic           [NUM_VCS-1:0] third_valid;
  landing_entry_t [NUM_VCS-1:0] third;

  // head on the link this cycle, for an empty vc
  logic                         arrival_head;
  logic           [   VC_W-1:0] arrival_vc;
  landing_entry_t               arrival;

  modport landing(
      output front_valid,
      output front,
      output second_valid,
      output second,
      output third_valid,
      output third,
      output arrival_head,
      output arrival_vc,
      output arrival
  );

  modport decide(
      input front_valid,
      input front,
      input second_valid,
      input second,
      input third_valid,
      input third,
      input arrival_head,
      input arrival_vc,
      input arrival
  );

  modport writer(input front_valid, input front);
endinterface
