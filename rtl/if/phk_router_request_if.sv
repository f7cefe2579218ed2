interface phk_router_request_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VCS = 2 * CLASSES;

  // first iteration requests, indexed by input port, vc and output port
  logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] escape;

  // held back for the second iteration of the previous slot
  logic [NUM_PORTS-1:0][VCS-1:0]                exclude_in;
  logic [NUM_PORTS-1:0][VCS-1:0]                exclude_out;

  modport vc_alloc(output request, output escape, input exclude_in, input exclude_out);

  modport switch_alloc(input request, input escape, output exclude_in, output exclude_out);
endinterface
