// Single-port RAM wrapper
// A read (ce_i high, we_i low) returns its word one cycle later, and rdata_o
// holds it until the next read. Arrays up to FLOP_MAX_BITS are built from
// flops. Larger ones are tiled from 64 x 256 macros, 256-bit slices across the
// width and 64-row groups across the depth, with only the addressed group
// enabled and the group of the last read steering the output. We rely on the
// macro holding rd_out through writes and idle cycles, as its model does.
module skh_ram_1rw #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    clk,
    ce_i,
    we_i,
    addr_i,
    wdata_i,
    rdata_o
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire ce_i;
  input wire we_i;
  input wire [ADDR_W-1:0] addr_i;
  input wire [WIDTH-1:0] wdata_i;
  output wire [WIDTH-1:0] rdata_o;

  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_ROWS = 64;
  localparam MACRO_ROW_W = 6;
  localparam MACRO_BITS = 256;
  localparam SLICES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam GROUPS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam PAD_W = SLICES * MACRO_BITS;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

      // Flop array
      reg [WIDTH-1:0] store_q [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce_i && we_i) begin
          store_q[addr_i] <= wdata_i;
        end
      end

      always @(posedge clk) begin
        if (ce_i && !we_i) begin
          rdata_q <= store_q[addr_i];
        end
      end

      assign rdata_o = rdata_q;

    end else begin : g_macros

      wire [ MACRO_ROW_W-1:0] row;
      wire [     GROUP_W-1:0] group;
      wire [       PAD_W-1:0] wdata_pad;
      wire [GROUPS*PAD_W-1:0] macro_rdata;
      reg  [     GROUP_W-1:0] rd_group_q;

      // Address split
      if (ADDR_W > MACRO_ROW_W) begin : g_deep
        assign row   = addr_i[MACRO_ROW_W-1:0];
        assign group = addr_i[ADDR_W-1:MACRO_ROW_W];
      end else begin : g_shallow
        assign row   = {{(MACRO_ROW_W - ADDR_W) {1'b0}}, addr_i};
        assign group = {GROUP_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
      end else begin : g_nopad
        assign wdata_pad = wdata_i;
      end

      // Macro tiles
      genvar grp;
      genvar slice;
      for (grp = 0; grp < GROUPS; grp = grp + 1) begin : g_group
        localparam [GROUP_W-1:0] GROUP_ID = grp;
        wire group_ce = ce_i & (group == GROUP_ID);
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          fakeram7_64x256 u_macro (
              .rd_out (macro_rdata[grp*PAD_W+slice*MACRO_BITS+:MACRO_BITS]),
              .addr_in(row),
              .we_in  (we_i),
              .wd_in  (wdata_pad[slice*MACRO_BITS+:MACRO_BITS]),
              .clk    (clk),
              .ce_in  (group_ce)
          );
        end
      end

      // Output steering
      always @(posedge clk) begin
        if (ce_i && !we_i) begin
          rd_group_q <= group;
        end
      end

      assign rdata_o = macro_rdata[rd_group_q*PAD_W+:WIDTH];

    end
  endgenerate

endmodule
