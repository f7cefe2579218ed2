package phk_formal_pkg;
  import phk_pkg::*;

  function automatic dir_e direction(int unsigned target, int unsigned position);
    if (target > position) return DIR_PLUS;
    if (target < position) return DIR_MINUS;
    return DIR_NONE;
  endfunction

  // route still to travel from mesh position (x, y) to dest
  function automatic route_t route_from(logic [NODE_W-1:0] dest, int unsigned mesh_x,
                                        int unsigned x, int unsigned y);
    route_t route;
    route.dx = direction(int'(dest) % mesh_x, x);
    route.dy = direction(int'(dest) / mesh_x, y);
    return route;
  endfunction

  // Heads that a legal upstream hop can deliver to a router with four neighbours. A packet
  // never turns back, and one that arrives on an escape vc or under forced dimension order
  // from the north or south has no x distance left.
  function automatic logic arrival_legal(int unsigned port, logic escape_kind, route_t route,
                                         mode_e mode, logic xy_only);
    logic legal;
    logic xy_hop;
    xy_hop = escape_kind || xy_only;
    legal = (route.dx != dir_e'(2'b11)) && (route.dy != dir_e'(2'b11)) &&
        ((mode != MODE_ORDERED) || escape_kind);
    case (port)
      int'(PORT_LOCAL): legal = legal && ((mode == MODE_ORDERED) == escape_kind);
      int'(PORT_EAST): legal = legal && (route.dx != DIR_PLUS);
      int'(PORT_WEST): legal = legal && (route.dx != DIR_MINUS);
      int'(PORT_NORTH):
      legal = legal && (route.dy != DIR_PLUS) && (!xy_hop || route.dx == DIR_NONE);
      int'(PORT_SOUTH):
      legal = legal && (route.dy != DIR_MINUS) && (!xy_hop || route.dx == DIR_NONE);
      default: legal = 1'b0;
    endcase
    return legal;
  endfunction

  // output port allowed for a head, given the route at this router
  function automatic logic port_allowed(int unsigned port, logic escape_kind, route_t route,
                                        mode_e mode, logic xy_only);
    logic [NUM_PORTS-1:0] productive;
    productive = route_productive(route);
    if (escape_kind || xy_only || mode == MODE_ORDERED) begin
      return (port == int'(route_xy_port(route))) && (escape_kind || mode != MODE_ORDERED);
    end
    return productive[port];
  endfunction

  // lookahead route written into a head leaving on port
  function automatic route_t route_after(int unsigned port, logic [NODE_W-1:0] dest,
                                         int unsigned mesh_x, int unsigned x, int unsigned y);
    case (port)
      int'(PORT_EAST):  return route_from(dest, mesh_x, x + 1, y);
      int'(PORT_WEST):  return route_from(dest, mesh_x, x - 1, y);
      int'(PORT_NORTH): return route_from(dest, mesh_x, x, y + 1);
      int'(PORT_SOUTH): return route_from(dest, mesh_x, x, y - 1);
      default:    return '{dx: DIR_NONE, dy: DIR_NONE};
    endcase
  endfunction

endpackage
