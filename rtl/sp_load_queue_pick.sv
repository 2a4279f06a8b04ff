// Oldest-first pick over a circular queue, in groups of eight
//
// Requests at or above the head index are older than those below it, so we
// pick the lowest request among those at or above the head, and the lowest
// request overall when there is none. Each half is a find-first inside every
// group of eight, then a find-first across the groups.
module sp_load_queue_pick #(
    parameter int unsigned N = 72
) (
    input  logic [N-1:0] i_req,
    input  logic [N-1:0] i_from_head,
    output logic [N-1:0] o_grant,
    output logic         o_valid
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned PADDED = GROUPS * GROUP;

  logic [PADDED-1:0] upper_req;
  logic [PADDED-1:0] any_req;
  logic [PADDED-1:0] upper_first;
  logic [PADDED-1:0] any_first;
  logic [GROUPS-1:0] upper_group_req;
  logic [GROUPS-1:0] any_group_req;
  logic [GROUPS-1:0] upper_group;
  logic [GROUPS-1:0] any_group;
  logic upper_valid;
  logic [PADDED-1:0] grant;

  always_comb begin
    upper_req        = '0;
    any_req          = '0;
    upper_req[N-1:0] = i_req & i_from_head;
    any_req[N-1:0]   = i_req;
  end

  // First request inside each group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    sp_prio_pick #(
        .N(GROUP)
    ) u_upper_pick (
        .i_req  (upper_req[g*GROUP+:GROUP]),
        .o_grant(upper_first[g*GROUP+:GROUP]),
        .o_valid(upper_group_req[g])
    );

    sp_prio_pick #(
        .N(GROUP)
    ) u_any_pick (
        .i_req  (any_req[g*GROUP+:GROUP]),
        .o_grant(any_first[g*GROUP+:GROUP]),
        .o_valid(any_group_req[g])
    );
  end

  // First group
  sp_prio_pick #(
      .N(GROUPS)
  ) u_upper_group_pick (
      .i_req  (upper_group_req),
      .o_grant(upper_group),
      .o_valid(upper_valid)
  );

  sp_prio_pick #(
      .N(GROUPS)
  ) u_any_group_pick (
      .i_req  (any_group_req),
      .o_grant(any_group),
      .o_valid(o_valid)
  );

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      grant[g*GROUP+:GROUP] = upper_valid ? (upper_first[g*GROUP+:GROUP] & {GROUP{upper_group[g]}})
                                          : (any_first[g*GROUP+:GROUP] & {GROUP{any_group[g]}});
    end
  end

  assign o_grant = grant[N-1:0];

`ifndef SYNTHESIS
  // Requests are unknown before the first reset edge in a four-state run
  always_comb begin
    a_grant_onehot :
    assert final ($isunknown(
        i_req
    ) || ($onehot0(
        o_grant
    ) && (o_grant & ~i_req) == '0 && o_valid == |o_grant));
  end
`endif

endmodule
