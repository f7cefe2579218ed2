module phk_switch_arb
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES       = NUM_CLASSES,
    localparam int unsigned VCS           = 2 * CLASSES,
    localparam int unsigned CLASS_INPUTS  = 2 * NUM_PORTS,
    localparam int unsigned CLASS_INDEX_W = (CLASSES > 1) ? $clog2(CLASSES) : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input logic [     RATE_W-1:0]               c0_rate,
    input logic [    BURST_W-1:0]               c0_burst,

    input logic [NUM_PORTS-1:0][         VCS-1:0]                   first_request,
    input logic [NUM_PORTS-1:0][         VCS-1:0]                   second_request,
    input logic [  CLASSES-1:0][CLASS_INPUTS-1:0][CLASS_INPUTS-1:0] older,
    input logic [  CLASSES-1:0][CLASS_INPUTS-1:0][CLASS_INPUTS-1:0] same_age,

    // grant taken by its input port this cycle
    input logic first_accepted,
    input logic second_accepted,

    output logic [NUM_PORTS-1:0][VCS-1:0] first_grant,
    output logic [NUM_PORTS-1:0][VCS-1:0] second_grant
);

  // bucket in 1/256 flit, signed because a grant made before the charge lands can overdraw it
  localparam int unsigned BUCKET_W = BURST_W + 8 + 3;
  localparam int unsigned TOKEN = 256;

  typedef logic [CLASSES-1:0] class_set_t;

  function automatic class_set_t rotate_pick(class_set_t candidates,
                                             logic [CLASS_INDEX_W-1:0] start);
    class_set_t pick;
    pick = '0;
    for (int offset = CLASSES - 1; offset >= 0; offset--) begin
      int cls;
      cls = int'(start) + offset;
      if (cls >= int'(CLASSES)) cls = cls - int'(CLASSES);
      if (candidates[cls]) begin
        pick = '0;
        pick[cls] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [CLASS_INDEX_W-1:0] class_index(class_set_t set);
    logic [CLASS_INDEX_W-1:0] index;
    index = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (set[cls]) index = CLASS_INDEX_W'(cls);
    end
    return index;
  endfunction

  logic signed [     BUCKET_W-1:0]                   bucket_q;
  logic                                              in_profile_q;
  logic        [              1:0]                   charged_q;
  logic        [              1:0]                   charged_next;
  logic signed [     BUCKET_W-1:0]                   bucket_next;
  logic signed [     BUCKET_W-1:0]                   token;
  logic        [      CLASSES-1:0][    WEIGHT_W-1:0] quota_q;
  logic        [      CLASSES-1:0][    WEIGHT_W-1:0] quota_next;
  logic        [CLASS_INDEX_W-1:0]                   pointer_q;
  logic        [CLASS_INDEX_W-1:0]                   pointer_next;
  class_set_t                                        weight_set;
  class_set_t                                        quota_set;

  logic        [      CLASSES-1:0][CLASS_INPUTS-1:0] first_class_request;
  logic        [      CLASSES-1:0][CLASS_INPUTS-1:0] second_class_request;
  logic        [      CLASSES-1:0][CLASS_INPUTS-1:0] first_class_grant;
  logic        [      CLASSES-1:0][CLASS_INPUTS-1:0] second_class_grant;
  class_set_t                                        first_classes;
  class_set_t                                        second_classes;
  class_set_t                                        first_pick;
  class_set_t                                        second_pick;
  logic                                              first_tier_one;
  logic                                              second_tier_one;
  logic                                              first_refill;
  logic                                              second_refill;

  // requests regrouped by class, index 2 * port + kind
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int kind = 0; kind < 2; kind++) begin
          first_class_request[cls][2*port+kind]  = first_request[port][2*cls+kind];
          second_class_request[cls][2*port+kind] = second_request[port][2*cls+kind];
        end
      end
      first_classes[cls]  = first_class_request[cls] != '0;
      second_classes[cls] = second_class_request[cls] != '0;
      weight_set[cls]     = class_weight[cls] != '0;
      quota_set[cls]      = quota_q[cls] != '0;
    end
  end

  // class tiers: class 0 in profile, then weighted round robin over flits
  always_comb begin
    class_set_t eligible;
    class_set_t refill_set;

    first_tier_one = in_profile_q && first_classes[0];
    eligible = first_classes & quota_set;
    refill_set = ((first_classes & weight_set) != '0) ? (first_classes & weight_set) :
        first_classes;
    first_refill = !first_tier_one && (eligible == '0);
    if (first_tier_one) begin
      first_pick = class_set_t'(1);
    end else begin
      first_pick = rotate_pick((first_refill ? refill_set : eligible), pointer_q);
    end

    second_tier_one = in_profile_q && second_classes[0];
    eligible = second_classes & quota_set;
    refill_set = ((second_classes & weight_set) != '0) ? (second_classes & weight_set) :
        second_classes;
    second_refill = !second_tier_one && (eligible == '0);
    if (second_tier_one) begin
      second_pick = class_set_t'(1);
    end else begin
      second_pick = rotate_pick((second_refill ? refill_set : eligible), pointer_q);
    end
  end

  // oldest head within each class, round robin among equal ages
  for (genvar cls = 0; cls < CLASSES; cls++) begin : gen_class
    phk_switch_age #(
        .N(CLASS_INPUTS)
    ) u_first_age (
        .clk     (clk),
        .rst_n   (rst_n),
        .req     (first_class_request[cls]),
        .older   (older[cls]),
        .same_age(same_age[cls]),
        .update  (first_accepted && first_pick[cls]),
        .grant   (first_class_grant[cls])
    );

    phk_switch_age #(
        .N(CLASS_INPUTS)
    ) u_second_age (
        .clk     (clk),
        .rst_n   (rst_n),
        .req     (second_class_request[cls]),
        .older   (older[cls]),
        .same_age(same_age[cls]),
        .update  (second_accepted && second_pick[cls]),
        .grant   (second_class_grant[cls])
    );
  end

  always_comb begin
    first_grant  = '0;
    second_grant = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int kind = 0; kind < 2; kind++) begin
          first_grant[port][2*cls+kind] = first_grant[port][2*cls+kind] ||
              (first_pick[cls] && first_class_grant[cls][2*port+kind]);
          second_grant[port][2*cls+kind] = second_grant[port][2*cls+kind] ||
              (second_pick[cls] && second_class_grant[cls][2*port+kind]);
        end
      end
    end
  end

  // weighted round robin state, the pointer leaves a class once its quota is spent
  always_comb begin
    logic refill;
    logic any_served;
    logic [CLASS_INDEX_W-1:0] served;
    refill = (first_accepted && first_refill) || (second_accepted && second_refill);
    for (int cls = 0; cls < CLASSES; cls++) begin
      logic [1:0] flits;
      logic [WEIGHT_W-1:0] start;
      logic [WEIGHT_W:0] left;
      flits = 2'(first_accepted && !first_tier_one && first_pick[cls]) +
          2'(second_accepted && !second_tier_one && second_pick[cls]);
      start = refill ? class_weight[cls] : quota_q[cls];
      left = {1'b0, start} - (WEIGHT_W + 1)'(flits);
      quota_next[cls] = left[WEIGHT_W] ? '0 : left[WEIGHT_W-1:0];
    end

    any_served = 1'b0;
    served = pointer_q;
    if (second_accepted && !second_tier_one) begin
      any_served = 1'b1;
      served = class_index(second_pick);
    end
    if (first_accepted && !first_tier_one) begin
      any_served = 1'b1;
      served = class_index(first_pick);
    end

    pointer_next = pointer_q;
    if (any_served) begin
      pointer_next = served;
      if (quota_next[served] == '0) begin
        pointer_next = (int'(served) == CLASSES - 1) ? '0 : served + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quota_q   <= '0;
      pointer_q <= '0;
    end else begin
      quota_q   <= quota_next;
      pointer_q <= pointer_next;
    end
  end

  // class 0 token bucket, charged a cycle late to keep it off the grant path
  always_comb begin
    logic signed [BUCKET_W-1:0] cap;
    logic signed [BUCKET_W-1:0] rate;
    logic signed [BUCKET_W-1:0] filled;
    cap = BUCKET_W'({c0_burst, 8'd0});
    rate = BUCKET_W'(c0_rate);
    token = BUCKET_W'(TOKEN);
    filled = bucket_q + rate;
    if (filled > cap) filled = cap;
    bucket_next  = filled - BUCKET_W'(charged_q) * token;
    charged_next = 2'(first_accepted && first_tier_one) + 2'(second_accepted && second_tier_one);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_q <= '0;
      in_profile_q <= 1'b0;
      charged_q <= '0;
    end else begin
      bucket_q <= bucket_next;
      in_profile_q <= bucket_next >= token;
      charged_q <= charged_next;
    end
  end

endmodule
