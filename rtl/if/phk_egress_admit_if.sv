interface phk_egress_admit_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // head taken by the decision
  logic               valid;
  logic [   VC_W-1:0] vc;
  logic [ DESC_W-1:0] desc;
  logic               store;

  // write state of every landing vc
  logic [NUM_VCS-1:0] vc_idle;
  logic [NUM_VCS-1:0] vc_lookahead;
  logic [NUM_VCS-1:0] vc_leaving;

  modport decide(
      output valid,
      output vc,
      output desc,
      output store,
      input vc_idle,
      input vc_lookahead,
      input vc_leaving
  );

  modport writer(
      input valid,
      input vc,
      input desc,
      input store,
      output vc_idle,
      output vc_lookahead,
      output vc_leaving
  );
endinterface
