// ============================================================================
// ms_slicer_formal.sv : slicer rank order proof harness
// ============================================================================

module ms_slicer_formal (
    input logic [ 1:0] mod,
    input logic [15:0] eps,
    input logic [ 3:0] rank_near,
    input logic [ 3:0] rank_far
);

  logic        [4:0] x_near;
  logic        [4:0] x_far;
  logic signed [5:0] limit;
  logic              ranks_legal;
  logic              near_inside;
  logic              far_inside;
  int                dist_near;
  int                dist_far;
  int                spec_near;

  // --------------------------------------------------------------------------
  // Two ranks of one eps
  // --------------------------------------------------------------------------
  ms_span_slicer u_near (
      .mod    (mod),
      .eps_int(eps[15:10]),
      .rank   (rank_near),
      .x      (x_near)
  );

  ms_span_slicer u_far (
      .mod    (mod),
      .eps_int(eps[15:10]),
      .rank   (rank_far),
      .x      (x_far)
  );

  // --------------------------------------------------------------------------
  // Point of a rank, from the arithmetic contract
  // --------------------------------------------------------------------------
  function automatic int spec_point(input int pam, input int value, input int rank);
    int c0;
    int up;
    int beyond;
    int other;
    int fewer;
    c0 = 2 * (value >>> 11) + 1;
    if (c0 > pam - 1) c0 = pam - 1;
    if (c0 < 1 - pam) c0 = 1 - pam;
    up     = (value >= 1024 * c0) ? 1 : -1;
    beyond = (up > 0) ? (pam - 1 - c0) / 2 : (c0 + pam - 1) / 2;
    other  = (up > 0) ? (c0 + pam - 1) / 2 : (pam - 1 - c0) / 2;
    fewer  = (beyond < other) ? beyond : other;
    if (rank == 0) return c0;
    if (rank <= 2 * fewer) begin
      if (rank % 2 == 1) return c0 + 2 * up * ((rank + 1) / 2);
      return c0 - 2 * up * (rank / 2);
    end
    if (beyond > other) return c0 + 2 * up * (rank - fewer);
    return c0 - 2 * up * (rank - fewer);
  endfunction

  function automatic int distance(input logic signed [15:0] value, input logic signed [4:0] x);
    int gap;
    gap = int'(value) - 1024 * int'(x);
    return (gap < 0) ? -gap : gap;
  endfunction

  assign limit       = 6'((2 << mod) - 1);
  assign ranks_legal = (rank_near < rank_far) && (int'(rank_far) < (2 << mod));
  assign near_inside = x_near[0] && $signed(x_near) <= limit && $signed(x_near) >= -limit;
  assign far_inside  = x_far[0] && $signed(x_far) <= limit && $signed(x_far) >= -limit;
  assign dist_near   = distance(eps, x_near);
  assign dist_far    = distance(eps, x_far);
  assign spec_near   = spec_point(2 << mod, int'($signed(eps)), int'(rank_near));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (ranks_legal) begin
      a_inside : assert (near_inside && far_inside);
      a_distinct : assert (x_near != x_far);
      a_nondecreasing : assert (dist_near <= dist_far);
      a_contract : assert (int'($signed(x_near)) == spec_near);
    end
  end

endmodule
