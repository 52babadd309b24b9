// Write-set data path
// Two single-port RAMs hold two beats for each of the 32 entries (entry e,
// beat b at row 2*e+b). Store bytes go to the store RAM through a one-row
// merge buffer, which reads a row once and then takes every later store to
// that row without another RAM access. ReadUnique data goes straight to the
// fill RAM, which gives fill writes priority. Every line read takes both RAMs
// in one cycle and picks each byte by its byte-valid bit in the next, for a
// forwarded load, a WriteBack beat or a snoop data beat.
module skh_txset_data (
    clk,
    rst_n,
    es_valid_i,
    es_row_i,
    es_word_i,
    es_data_i,
    es_bytes_i,
    es_done_o,
    lr_valid_i,
    lr_row_i,
    lr_gnt_o,
    lr_data_o,
    lrd_entry_o,
    lrd_beat_o,
    lrd_mask_i,
    sj_start_i,
    sj_entry_i,
    sj_busy_o,
    snp_data_valid_o,
    snp_data_o,
    wb_start_i,
    wb_entry_i,
    wd_idle_o,
    mp_wdat_valid_o,
    mp_wdat_ready_i,
    mp_wdat_data_o,
    mp_rsp_valid_i,
    mp_rsp_op_i,
    mp_rsp_id_i,
    mp_rsp_beat_i,
    mp_rsp_data_i
);

  `include "skh_defs.vh"

  localparam ENT_W = 5;
  localparam ROW_W = 6;
  localparam ROWS = 64;
  localparam BEAT_BYTES = 32;
  localparam WORD_W = 64;

  localparam MB_W = 2;
  localparam [MB_W-1:0] MB_EMPTY = 2'd0;
  localparam [MB_W-1:0] MB_READ = 2'd1;
  localparam [MB_W-1:0] MB_CLEAN = 2'd2;
  localparam [MB_W-1:0] MB_DIRTY = 2'd3;

  localparam WHO_W = 2;
  localparam [WHO_W-1:0] WHO_SNOOP = 2'd0;
  localparam [WHO_W-1:0] WHO_LOAD = 2'd1;
  localparam [WHO_W-1:0] WHO_DRAIN = 2'd2;

  localparam SJ_W = 2;
  localparam [SJ_W-1:0] SJ_IDLE = 2'd0;
  localparam [SJ_W-1:0] SJ_BEAT0 = 2'd1;
  localparam [SJ_W-1:0] SJ_BEAT1 = 2'd2;
  localparam [SJ_W-1:0] SJ_TAIL = 2'd3;

  localparam WD_W = 2;
  localparam [WD_W-1:0] WD_IDLE = 2'd0;
  localparam [WD_W-1:0] WD_READ = 2'd1;
  localparam [WD_W-1:0] WD_WAIT = 2'd2;
  localparam [WD_W-1:0] WD_HOLD = 2'd3;

  input wire clk;
  input wire rst_n;

  // Store at the head of the execution queue
  input wire es_valid_i;
  input wire [ROW_W-1:0] es_row_i;
  input wire [1:0] es_word_i;
  input wire [WORD_W-1:0] es_data_i;
  input wire [7:0] es_bytes_i;
  output wire es_done_o;

  // Load at the head of the execution queue
  input wire lr_valid_i;
  input wire [ROW_W-1:0] lr_row_i;
  output wire lr_gnt_o;
  output wire [BEAT_W-1:0] lr_data_o;

  // Byte-valid bits of the row in its output cycle
  output wire [ENT_W-1:0] lrd_entry_o;
  output wire lrd_beat_o;
  input wire [BEAT_BYTES-1:0] lrd_mask_i;

  // Snoop data
  input wire sj_start_i;
  input wire [ENT_W-1:0] sj_entry_i;
  output wire sj_busy_o;
  output wire snp_data_valid_o;
  output wire [BEAT_W-1:0] snp_data_o;

  // WriteBack data
  input wire wb_start_i;
  input wire [ENT_W-1:0] wb_entry_i;
  output wire wd_idle_o;
  output wire mp_wdat_valid_o;
  input wire mp_wdat_ready_i;
  output wire [BEAT_W-1:0] mp_wdat_data_o;

  // Fills
  input wire mp_rsp_valid_i;
  input wire [RSPOP_W-1:0] mp_rsp_op_i;
  input wire [ENT_W-1:0] mp_rsp_id_i;
  input wire mp_rsp_beat_i;
  input wire [BEAT_W-1:0] mp_rsp_data_i;

  integer b;

  // Merge buffer
  reg [MB_W-1:0] mb_state_q;
  reg [ROW_W-1:0] mb_row_q;
  reg [BEAT_W-1:0] mb_data_q;
  reg [BEAT_BYTES-1:0] mb_known_q;

  // Store placed in its beat
  wire [4:0] es_shift = {es_word_i, 3'b000};
  wire [BEAT_BYTES-1:0] es_bytes = {24'd0, es_bytes_i} << es_shift;
  wire [BEAT_W-1:0] es_data = {192'd0, es_data_i} << {es_shift, 3'b000};

  wire es_hit = es_valid_i & (mb_state_q != MB_EMPTY) & (mb_row_q == es_row_i);
  wire es_need_flush = es_valid_i & ~es_hit & (mb_state_q == MB_DIRTY);
  wire es_need_read = es_valid_i & ~es_hit & ((mb_state_q == MB_EMPTY) | (mb_state_q == MB_CLEAN));

  // Snoop job and drain state
  reg [SJ_W-1:0] sj_state_q;
  reg [ENT_W-1:0] sj_entry_q;
  reg [WD_W-1:0] wd_state_q;
  reg [ENT_W-1:0] wd_entry_q;
  reg wd_beat_q;

  // Port arbitration
  // Snoop data goes first because the memory port holds every later snoop
  // result until both beats are in. Fill writes own the fill RAM, so a line
  // read waits for a cycle without one.
  wire fill_we = mp_rsp_valid_i & (mp_rsp_op_i == RSP_DATA);
  wire sj_want = (sj_state_q == SJ_BEAT0) | (sj_state_q == SJ_BEAT1);
  wire sj_go = sj_want & ~fill_we;
  wire es_port = (es_need_flush | es_need_read) & ~sj_go;
  wire lr_go = lr_valid_i & ~fill_we & ~sj_go;
  wire wd_go = (wd_state_q == WD_READ) & ~fill_we & ~sj_go & ~es_port & ~lr_go;
  wire idle_flush = (mb_state_q == MB_DIRTY) & ~es_need_flush & ~sj_go & ~es_port & ~lr_go & ~wd_go;
  wire line_rd = sj_go | lr_go | wd_go;

  reg [ROW_W-1:0] rd_row;

  always @(*) begin
    if (sj_go) begin
      rd_row = {sj_entry_q, sj_state_q == SJ_BEAT1};
    end else if (lr_go) begin
      rd_row = lr_row_i;
    end else begin
      rd_row = {wd_entry_q, wd_beat_q};
    end
  end

  assign es_done_o = es_hit | (es_need_read & es_port);
  assign lr_gnt_o  = lr_go;

  // RAMs
  wire st_ce = line_rd | es_port | idle_flush;
  wire st_we = (es_port & es_need_flush) | idle_flush;
  wire [ROW_W-1:0] st_addr = line_rd ? rd_row : (st_we ? mb_row_q : es_row_i);
  wire [BEAT_W-1:0] st_rdata;
  wire fl_ce = fill_we | line_rd;
  wire [ROW_W-1:0] fl_addr = fill_we ? {mp_rsp_id_i, mp_rsp_beat_i} : rd_row;
  wire [BEAT_W-1:0] fl_rdata;

  skh_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(BEAT_W)
  ) u_store_ram (
      .clk(clk),
      .ce_i(st_ce),
      .we_i(st_we),
      .addr_i(st_addr),
      .wdata_i(mb_data_q),
      .rdata_o(st_rdata)
  );

  skh_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(BEAT_W)
  ) u_fill_ram (
      .clk(clk),
      .ce_i(fl_ce),
      .we_i(fill_we),
      .addr_i(fl_addr),
      .wdata_i(mp_rsp_data_i),
      .rdata_o(fl_rdata)
  );

  // Merge buffer update
  reg [BEAT_W-1:0] mb_base;
  reg [BEAT_W-1:0] mb_merged;

  always @(*) begin
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin
      if (mb_state_q == MB_READ && !mb_known_q[b]) begin
        mb_base[b*8+:8] = st_rdata[b*8+:8];
      end else begin
        mb_base[b*8+:8] = mb_data_q[b*8+:8];
      end
      mb_merged[b*8+:8] = es_bytes[b] ? es_data[b*8+:8] : mb_base[b*8+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_state_q <= MB_EMPTY;
      mb_row_q   <= {ROW_W{1'b0}};
      mb_known_q <= {BEAT_BYTES{1'b0}};
    end else begin
      if (es_need_read && es_port) begin
        mb_state_q <= MB_READ;
        mb_row_q   <= es_row_i;
        mb_known_q <= es_bytes;
      end else if (es_hit) begin
        mb_state_q <= MB_DIRTY;
        mb_known_q <= (mb_state_q == MB_READ) ? {BEAT_BYTES{1'b1}} : (mb_known_q | es_bytes);
      end else if (mb_state_q == MB_READ) begin
        mb_state_q <= MB_DIRTY;
        mb_known_q <= {BEAT_BYTES{1'b1}};
      end else if (st_we) begin
        mb_state_q <= MB_CLEAN;
      end
    end
  end

  always @(posedge clk) begin
    if (es_need_read && es_port) begin
      mb_data_q <= es_data;
    end else if (es_hit) begin
      mb_data_q <= mb_merged;
    end else if (mb_state_q == MB_READ) begin
      mb_data_q <= mb_base;
    end
  end

  // Line read output
  reg rd_valid_q;
  reg [WHO_W-1:0] rd_who_q;
  reg [ROW_W-1:0] rd_row_q;
  reg [BEAT_W-1:0] rd_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_who_q   <= WHO_SNOOP;
      rd_row_q   <= {ROW_W{1'b0}};
    end else begin
      rd_valid_q <= line_rd;
      if (line_rd) begin
        rd_who_q <= sj_go ? WHO_SNOOP : (lr_go ? WHO_LOAD : WHO_DRAIN);
        rd_row_q <= rd_row;
      end
    end
  end

  assign lrd_entry_o = rd_row_q[ROW_W-1:1];
  assign lrd_beat_o  = rd_row_q[0];

  // The merge buffer may still hold the newest store bytes of the row
  wire mb_bypass = (mb_state_q != MB_EMPTY) & (mb_row_q == rd_row_q);

  always @(*) begin
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin
      if (!lrd_mask_i[b]) begin
        rd_beat[b*8+:8] = fl_rdata[b*8+:8];
      end else if (mb_bypass && mb_known_q[b]) begin
        rd_beat[b*8+:8] = mb_data_q[b*8+:8];
      end else begin
        rd_beat[b*8+:8] = st_rdata[b*8+:8];
      end
    end
  end

  assign lr_data_o = rd_beat;

  // Snoop data job
  reg snp_valid_q;
  reg [BEAT_W-1:0] snp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sj_state_q  <= SJ_IDLE;
      sj_entry_q  <= {ENT_W{1'b0}};
      snp_valid_q <= 1'b0;
    end else begin
      snp_valid_q <= rd_valid_q & (rd_who_q == WHO_SNOOP);
      case (sj_state_q)
        SJ_IDLE: begin
          if (sj_start_i) begin
            sj_state_q <= SJ_BEAT0;
            sj_entry_q <= sj_entry_i;
          end
        end
        SJ_BEAT0: begin
          if (sj_go) begin
            sj_state_q <= SJ_BEAT1;
          end
        end
        SJ_BEAT1: begin
          if (sj_go) begin
            sj_state_q <= SJ_TAIL;
          end
        end
        default: begin
          sj_state_q <= SJ_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rd_valid_q && rd_who_q == WHO_SNOOP) begin
      snp_data_q <= rd_beat;
    end
  end

  assign sj_busy_o = sj_state_q != SJ_IDLE;
  assign snp_data_valid_o = snp_valid_q;
  assign snp_data_o = snp_data_q;

  // WriteBack beats
  reg [BEAT_W-1:0] wdat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_state_q <= WD_IDLE;
      wd_entry_q <= {ENT_W{1'b0}};
      wd_beat_q  <= 1'b0;
    end else begin
      case (wd_state_q)
        WD_IDLE: begin
          if (wb_start_i) begin
            wd_state_q <= WD_READ;
            wd_entry_q <= wb_entry_i;
            wd_beat_q  <= 1'b0;
          end
        end
        WD_READ: begin
          if (wd_go) begin
            wd_state_q <= WD_WAIT;
          end
        end
        WD_WAIT: begin
          wd_state_q <= WD_HOLD;
        end
        default: begin
          if (mp_wdat_ready_i) begin
            wd_state_q <= wd_beat_q ? WD_IDLE : WD_READ;
            wd_beat_q  <= ~wd_beat_q;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rd_valid_q && rd_who_q == WHO_DRAIN) begin
      wdat_q <= rd_beat;
    end
  end

  assign wd_idle_o = wd_state_q == WD_IDLE;
  assign mp_wdat_valid_o = wd_state_q == WD_HOLD;
  assign mp_wdat_data_o = wdat_q;

endmodule
