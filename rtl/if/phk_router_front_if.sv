interface phk_router_front_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VCS = 2 * CLASSES;

  // front flit of every vc
  logic   [VCS-1:0]             valid;
  logic   [VCS-1:0]             head;
  logic   [VCS-1:0]             tail;
  route_t [VCS-1:0]             route;
  logic   [VCS-1:0]             ordered;
  logic   [VCS-1:0][ AGE_W-1:0] level;

  // packet state
  logic   [VCS-1:0]             active;
  logic   [VCS-1:0][PORT_W-1:0] alloc_port;
  logic   [VCS-1:0]             alloc_escape;

  modport unit(
      output valid,
      output head,
      output tail,
      output route,
      output ordered,
      output level,
      output active,
      output alloc_port,
      output alloc_escape
  );

  modport vc_alloc(
      input valid,
      input head,
      input route,
      input ordered,
      input active,
      input alloc_port,
      input alloc_escape
  );

  modport switch_alloc(input level);
endinterface
