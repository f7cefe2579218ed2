interface phk_egress_heads_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // front two entries of every landing vc
  logic           [NUM_VCS-1:0] front_valid;
  landing_entry_t [NUM_VCS-1:0] front;
  logic           [NUM_VCS-1:0] second_valid;
  landing_entry_t [NUM_VCS-1:0] second;

  // head on the link this cycle, for an empty vc
  logic                         arrival_head;
  logic           [   VC_W-1:0] arrival_vc;
  landing_entry_t               arrival;

  modport landing(
      output front_valid,
      output front,
      output second_valid,
      output second,
      output arrival_head,
      output arrival_vc,
      output arrival
  );

  modport decide(
      input front_valid,
      input front,
      input second_valid,
      input second,
      input arrival_head,
      input arrival_vc,
      input arrival
  );

  modport writer(input front_valid, input front);
endinterface
