// Lowest set bit of a pool, by a prefix OR in log steps.
// Included inside module bodies after skh_defs.vh. The width is that of the
// context numbers, the widest pool. Narrower pools are padded with zeros above
// and keep only their own bits of the result, so synthesis removes the rest.

localparam FIRST_SET_W = 1 << CTXN_W;

function automatic [FIRST_SET_W-1:0] first_set;
  input [FIRST_SET_W-1:0] pool;
  reg [FIRST_SET_W-1:0] below;
  integer step;
  begin
    below = pool << 1;
    for (step = 1; step < FIRST_SET_W; step = step * 2) begin
      below = below | (below << step);
    end
    first_set = pool & ~below;
  end
endfunction
