// For every tag, the OR of the slice sets of all tags older than it. Age runs
// circularly from the head tag. Tags at or above the head form the older segment and
// tags below it the younger one; two log-depth prefix ORs over the tag index then
// cover both cases without rotating the sets.

module bv_seq_older #(
    parameter integer TAGS   = 32,
    parameter integer TAG_W  = $clog2(TAGS),
    parameter integer SLICES = 64
) (
    input  wire [TAGS*SLICES-1:0] pend,
    input  wire [      TAG_W-1:0] head_tag,
    output reg  [TAGS*SLICES-1:0] older_any
);

  localparam integer LEVELS = $clog2(TAGS);

  // Split at the head
  reg [TAGS*SLICES-1:0] above_head;
  reg [TAGS*SLICES-1:0] below_head;

  always @* begin : p_split
    integer t;
    for (t = 0; t < TAGS; t = t + 1) begin
      if (t >= head_tag) begin
        above_head[t*SLICES+:SLICES] = pend[t*SLICES+:SLICES];
        below_head[t*SLICES+:SLICES] = {SLICES{1'b0}};
      end else begin
        above_head[t*SLICES+:SLICES] = {SLICES{1'b0}};
        below_head[t*SLICES+:SLICES] = pend[t*SLICES+:SLICES];
      end
    end
  end

  // Inclusive prefix ORs, Kogge-Stone
  genvar level;
  genvar tag;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_scan
      wire [TAGS*SLICES-1:0] above;
      wire [TAGS*SLICES-1:0] below;
      if (level == 0) begin : g_first
        assign above = above_head;
        assign below = below_head;
      end else begin : g_next
        for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
          if (tag >= (1 << (level - 1))) begin : g_merge
            assign above[tag*SLICES+:SLICES] = g_scan[level-1].above[tag*SLICES+:SLICES] |
                g_scan[level-1].above[(tag-(1<<(level-1)))*SLICES+:SLICES];
            assign below[tag*SLICES+:SLICES] = g_scan[level-1].below[tag*SLICES+:SLICES] |
                g_scan[level-1].below[(tag-(1<<(level-1)))*SLICES+:SLICES];
          end else begin : g_pass
            assign above[tag*SLICES+:SLICES] = g_scan[level-1].above[tag*SLICES+:SLICES];
            assign below[tag*SLICES+:SLICES] = g_scan[level-1].below[tag*SLICES+:SLICES];
          end
        end
      end
    end
  endgenerate

  wire [TAGS*SLICES-1:0] above_incl = g_scan[LEVELS].above;
  wire [TAGS*SLICES-1:0] below_incl = g_scan[LEVELS].below;

  // Exclusive prefix per tag
  // A tag at or above the head sees the older tags between the head and itself. A tag
  // below the head has wrapped, so it sees every tag from the head up plus those below it.
  always @* begin : p_select
    integer t;
    for (t = 0; t < TAGS; t = t + 1) begin
      if (t == 0) begin
        older_any[t*SLICES+:SLICES] = head_tag == {TAG_W{1'b0}} ? {SLICES{1'b0}} :
            above_incl[(TAGS-1)*SLICES+:SLICES];
      end else if (t >= head_tag) begin
        older_any[t*SLICES+:SLICES] = above_incl[(t-1)*SLICES+:SLICES];
      end else begin
        older_any[t*SLICES+:SLICES] = above_incl[(TAGS-1)*SLICES+:SLICES] |
            below_incl[(t-1)*SLICES+:SLICES];
      end
    end
  end

endmodule
