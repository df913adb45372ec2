// Exact table update sequencer

`include "dfc_defs.vh"

module dfc_update_exact #(
    parameter NUM_STAGES = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       start_insert,
    input  wire                       start_delete,
    input  wire                       start_move,
    input  wire [                1:0] start_stage,
    input  wire [  `DFC_EX_KEY_W-1:0] key,
    input  wire [     `DFC_ACT_W-1:0] action,
    input  wire                       shadow_epoch,
    output wire                       done,
    output wire [      `DFC_ST_W-1:0] status,
    output wire [               31:0] info,
    output wire                       req_valid,
    output wire [     `DFC_TGT_W-1:0] req_target,
    output wire [                1:0] req_stage,
    output reg  [  `DFC_UPD_OP_W-1:0] req_op,
    output reg  [`DFC_UPD_ADDR_W-1:0] req_addr,
    output reg  [                1:0] req_vis_we,
    output reg  [                1:0] req_vis_val,
    output wire [`DFC_UPD_MASK_W-1:0] req_mask,
    output reg  [`DFC_UPD_DATA_W-1:0] req_data,
    input  wire                       req_done,
    input  wire                       rsp_valid,
    input  wire [`DFC_EXR_READ_W-1:0] rsp_data
);

  localparam STASH = `DFC_EX_STASH;
  localparam WAYS = `DFC_EX_WAYS;
  localparam BKT_W = `DFC_EX_ALT_W;
  localparam SEARCH_W = `DFC_EXR_SEARCH_W;
  localparam LAST_STAGE_INDEX = NUM_STAGES - 1;
  localparam [1:0] LAST_STAGE = LAST_STAGE_INDEX[1:0];

  localparam [4:0] X_IDLE = 5'd0;
  localparam [4:0] X_SEARCH = 5'd1;
  localparam [4:0] X_SEARCH_WAIT = 5'd2;
  localparam [4:0] X_DECIDE = 5'd3;
  localparam [4:0] X_WRITE = 5'd4;
  localparam [4:0] X_DONE = 5'd5;
  localparam [4:0] M_STAGE = 5'd6;
  localparam [4:0] M_SCAN = 5'd7;
  localparam [4:0] M_SCAN_WAIT = 5'd8;
  localparam [4:0] M_NEXT = 5'd9;
  localparam [4:0] M_READ = 5'd10;
  localparam [4:0] M_READ_WAIT = 5'd11;
  localparam [4:0] M_SEARCH = 5'd12;
  localparam [4:0] M_SEARCH_WAIT = 5'd13;
  localparam [4:0] M_WRITE = 5'd14;
  localparam [4:0] M_CLEAR = 5'd15;
  localparam [4:0] X_MOVE = 5'd16;

  reg [                    4:0] state_reg;
  reg                           insert_reg;
  reg [                    1:0] stage_reg;
  // Search responses leave bits between the bucket fields unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [           SEARCH_W-1:0] search_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       `DFC_EXE_ALT-1:0] entry_reg;
  reg [              STASH-1:0] pending_reg;
  reg [`DFC_UPD_EX_STASH_W-1:0] stash_index_reg;
  reg                           stuck_reg;
  reg [                    3:0] stash_dirty_reg;
  reg [          `DFC_ST_W-1:0] status_reg;
  reg [                   31:0] info_reg;
  reg                           place_table_reg;
  reg                           place_stash_reg;
  reg [  `DFC_UPD_EX_WAY_W-1:0] place_way_reg;
  reg [              BKT_W-1:0] place_bucket_reg;
  reg [              BKT_W-1:0] place_alt_reg;

  // Lowest set bit
  function [1:0] lowest4;
    input [3:0] bits;
    begin
      casez (bits)
        4'b???1: lowest4 = 2'd0;
        4'b??10: lowest4 = 2'd1;
        4'b?100: lowest4 = 2'd2;
        default: lowest4 = 2'd3;
      endcase
    end
  endfunction

  function [3:0] lowest16;
    input [15:0] bits;
    integer i;
    begin
      lowest16 = 4'd0;
      for (i = STASH - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest16 = i[3:0];
        end
      end
    end
  endfunction

  // Search response fields
  wire [ 2*WAYS-1:0] hit;
  wire [ 4*WAYS-1:0] hit_vis;
  wire [ 2*WAYS-1:0] free;
  wire [  BKT_W-1:0] bucket0;
  wire [  BKT_W-1:0] bucket1;
  wire [  STASH-1:0] stash_hit;
  wire [2*STASH-1:0] stash_vis;
  wire [  STASH-1:0] stash_free;

  assign hit = search_reg[`DFC_EXR_HIT+:2*WAYS];
  assign hit_vis = search_reg[`DFC_EXR_HIT_VIS+:4*WAYS];
  assign free = search_reg[`DFC_EXR_FREE+:2*WAYS];
  assign bucket0 = search_reg[`DFC_EXR_BKT0+:BKT_W];
  assign bucket1 = search_reg[`DFC_EXR_BKT1+:BKT_W];
  assign stash_hit = search_reg[`DFC_EXR_STASH_HIT+:STASH];
  assign stash_vis = search_reg[`DFC_EXR_STASH_VIS+:2*STASH];
  assign stash_free = search_reg[`DFC_EXR_STASH_FREE+:STASH];

  // Places holding the key in the shadow epoch, and places that are free
  reg [2*WAYS-1:0] way_live;
  reg [STASH-1:0] stash_live;
  reg [STASH-1:0] scan_both;
  integer w;
  always @* begin
    for (w = 0; w < 2 * WAYS; w = w + 1) begin
      way_live[w] = hit[w] && hit_vis[2*w+shadow_epoch];
    end
    for (w = 0; w < STASH; w = w + 1) begin
      stash_live[w] = stash_hit[w] && stash_vis[2*w+shadow_epoch];
      scan_both[w]  = rsp_data[`DFC_EXR_STASH_VIS+2*w] && rsp_data[`DFC_EXR_STASH_VIS+2*w+1];
    end
  end

  wire       free0_any;
  wire       free1_any;
  wire       live0_any;
  wire       live1_any;
  wire [1:0] free0_way;
  wire [1:0] free1_way;
  wire [1:0] live0_way;
  wire [1:0] live1_way;

  assign free0_any = |free[0+:WAYS];
  assign free1_any = |free[WAYS+:WAYS];
  assign live0_any = |way_live[0+:WAYS];
  assign live1_any = |way_live[WAYS+:WAYS];
  assign free0_way = lowest4(free[0+:WAYS]);
  assign free1_way = lowest4(free[WAYS+:WAYS]);
  assign live0_way = lowest4(way_live[0+:WAYS]);
  assign live1_way = lowest4(way_live[WAYS+:WAYS]);

  // Place code of the completion info
  wire [1:0] place_code;

  assign place_code = place_stash_reg ? `DFC_EXI_STASH :
      (place_table_reg ? `DFC_EXI_TABLE1 : `DFC_EXI_TABLE0);

  // Displacement search when both buckets are full
  wire                         mover_start;
  wire                         mover_done;
  wire                         mover_found;
  wire                         mover_place_table;
  wire [`DFC_UPD_EX_WAY_W-1:0] mover_place_way;
  wire [            BKT_W-1:0] mover_place_bucket;
  wire                         mover_req_valid;
  wire [    `DFC_UPD_OP_W-1:0] mover_req_op;
  wire [  `DFC_UPD_ADDR_W-1:0] mover_req_addr;
  wire [                  1:0] mover_req_vis_we;
  wire [                  1:0] mover_req_vis_val;
  wire [       `DFC_EXE_W-1:0] mover_req_entry;
  wire                         mover_active;

  assign mover_active = (state_reg == X_MOVE);
  assign mover_start = (state_reg == X_DECIDE) && insert_reg && !live0_any && !live1_any &&
      !(|stash_live) && !free0_any && !free1_any;

  dfc_update_mover u_mover (
      .clk         (clk),
      .rst         (rst),
      .start       (mover_start),
      .bucket0     (bucket0),
      .bucket1     (bucket1),
      .key         (key),
      .action      (action),
      .shadow_epoch(shadow_epoch),
      .done        (mover_done),
      .found       (mover_found),
      .place_table (mover_place_table),
      .place_way   (mover_place_way),
      .place_bucket(mover_place_bucket),
      .req_valid   (mover_req_valid),
      .req_op      (mover_req_op),
      .req_addr    (mover_req_addr),
      .req_vis_we  (mover_req_vis_we),
      .req_vis_val (mover_req_vis_val),
      .req_entry   (mover_req_entry),
      .req_done    (req_done && mover_active),
      .rsp_valid   (rsp_valid && mover_active),
      .rsp_data    (rsp_data)
  );

  // Sequence the ops of one command or of the stash move-back
  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= X_IDLE;
      insert_reg       <= 1'b0;
      stage_reg        <= 2'd0;
      pending_reg      <= {STASH{1'b0}};
      stash_index_reg  <= 4'd0;
      stuck_reg        <= 1'b0;
      stash_dirty_reg  <= 4'd0;
      status_reg       <= `DFC_ST_OK;
      info_reg         <= 32'd0;
      place_table_reg  <= 1'b0;
      place_stash_reg  <= 1'b0;
      place_way_reg    <= 2'd0;
      place_bucket_reg <= {BKT_W{1'b0}};
      place_alt_reg    <= {BKT_W{1'b0}};
    end else begin
      case (state_reg)
        X_IDLE: begin
          status_reg <= `DFC_ST_OK;
          info_reg   <= 32'd0;
          if (start_insert || start_delete) begin
            state_reg  <= X_SEARCH;
            insert_reg <= start_insert;
            stage_reg  <= start_stage;
          end else if (start_move) begin
            state_reg <= M_STAGE;
            stage_reg <= 2'd0;
          end
        end
        X_SEARCH: begin
          if (req_done) begin
            state_reg <= X_SEARCH_WAIT;
          end
        end
        X_SEARCH_WAIT: begin
          if (rsp_valid) begin
            state_reg <= X_DECIDE;
          end
        end
        X_DECIDE: begin
          state_reg <= X_WRITE;
          if (insert_reg) begin
            place_stash_reg <= 1'b0;
            if (live0_any || live1_any || (|stash_live)) begin
              status_reg <= `DFC_ST_EXISTS;
              state_reg  <= X_DONE;
            end else if (free0_any) begin
              place_table_reg  <= 1'b0;
              place_way_reg    <= free0_way;
              place_bucket_reg <= bucket0;
              place_alt_reg    <= bucket1;
            end else if (free1_any) begin
              place_table_reg  <= 1'b1;
              place_way_reg    <= free1_way;
              place_bucket_reg <= bucket1;
              place_alt_reg    <= bucket0;
            end else begin
              state_reg <= X_MOVE;
            end
          end else begin
            place_stash_reg <= 1'b0;
            if (live0_any) begin
              place_table_reg  <= 1'b0;
              place_way_reg    <= live0_way;
              place_bucket_reg <= bucket0;
            end else if (live1_any) begin
              place_table_reg  <= 1'b1;
              place_way_reg    <= live1_way;
              place_bucket_reg <= bucket1;
            end else if (|stash_live) begin
              place_stash_reg  <= 1'b1;
              place_way_reg    <= 2'd0;
              place_bucket_reg <= {{(BKT_W - 4) {1'b0}}, lowest16(stash_live)};
            end else begin
              status_reg <= `DFC_ST_MISSING;
              state_reg  <= X_DONE;
            end
          end
        end
        X_WRITE: begin
          if (req_done) begin
            state_reg <= X_DONE;
            info_reg <= {
              16'd0,
              {(`DFC_EXI_INDEX_W - BKT_W) {1'b0}},
              place_bucket_reg,
              place_way_reg,
              place_code
            };
            if (insert_reg && place_stash_reg) begin
              stash_dirty_reg[stage_reg] <= 1'b1;
            end
          end
        end
        X_MOVE: begin
          if (mover_done) begin
            if (mover_found) begin
              state_reg <= X_DONE;
              info_reg <= {
                16'd0,
                {(`DFC_EXI_INDEX_W - BKT_W) {1'b0}},
                mover_place_bucket,
                mover_place_way,
                mover_place_table ? `DFC_EXI_TABLE1 : `DFC_EXI_TABLE0
              };
            end else if (|stash_free) begin
              state_reg        <= X_WRITE;
              place_stash_reg  <= 1'b1;
              place_way_reg    <= 2'd0;
              place_bucket_reg <= {{(BKT_W - 4) {1'b0}}, lowest16(stash_free)};
              place_alt_reg    <= bucket0;
            end else begin
              status_reg <= `DFC_ST_STASH_FULL;
              state_reg  <= X_DONE;
            end
          end
        end
        X_DONE: begin
          state_reg <= X_IDLE;
        end
        M_STAGE: begin
          stuck_reg <= 1'b0;
          if (stash_dirty_reg[stage_reg]) begin
            state_reg <= M_SCAN;
          end else if (stage_reg == LAST_STAGE) begin
            state_reg <= X_DONE;
          end else begin
            stage_reg <= stage_reg + 2'd1;
          end
        end
        M_SCAN: begin
          if (req_done) begin
            state_reg <= M_SCAN_WAIT;
          end
        end
        M_SCAN_WAIT: begin
          if (rsp_valid) begin
            state_reg <= M_NEXT;
          end
        end
        M_NEXT: begin
          if (pending_reg == {STASH{1'b0}}) begin
            stash_dirty_reg[stage_reg] <= stuck_reg;
            if (stage_reg == LAST_STAGE) begin
              state_reg <= X_DONE;
            end else begin
              stage_reg <= stage_reg + 2'd1;
              state_reg <= M_STAGE;
            end
          end else begin
            stash_index_reg <= lowest16(pending_reg);
            state_reg       <= M_READ;
          end
        end
        M_READ: begin
          if (req_done) begin
            state_reg <= M_READ_WAIT;
          end
        end
        M_READ_WAIT: begin
          if (rsp_valid) begin
            state_reg <= M_SEARCH;
          end
        end
        M_SEARCH: begin
          if (req_done) begin
            state_reg <= M_SEARCH_WAIT;
          end
        end
        M_SEARCH_WAIT: begin
          if (rsp_valid) begin
            state_reg <= M_WRITE;
          end
        end
        M_WRITE: begin
          if (!free0_any && !free1_any) begin
            stuck_reg                    <= 1'b1;
            pending_reg[stash_index_reg] <= 1'b0;
            state_reg                    <= M_NEXT;
          end else if (req_done) begin
            state_reg <= M_CLEAR;
          end
        end
        M_CLEAR: begin
          if (req_done) begin
            pending_reg[stash_index_reg] <= 1'b0;
            state_reg                    <= M_NEXT;
          end
        end
        default: begin
          state_reg <= X_IDLE;
        end
      endcase

      if ((state_reg == M_SCAN_WAIT) && rsp_valid) begin
        pending_reg <= scan_both;
      end
    end
  end

  // Latch responses
  always @(posedge clk) begin
    if (rsp_valid && ((state_reg == X_SEARCH_WAIT) || (state_reg == M_SCAN_WAIT) ||
                      (state_reg == M_SEARCH_WAIT))) begin
      search_reg <= rsp_data[0+:SEARCH_W];
    end
    if (rsp_valid && (state_reg == M_READ_WAIT)) begin
      entry_reg <= rsp_data[`DFC_EXR_ENTRY+:`DFC_EXE_ALT];
    end
  end

  // Request of the current step
  wire [`DFC_EXE_W-1:0] new_entry;
  wire [`DFC_EXE_W-1:0] moved_entry;
  wire [           1:0] shadow_onehot;
  wire                  move_table;
  wire [           1:0] move_way;
  wire [     BKT_W-1:0] move_bucket;
  wire [     BKT_W-1:0] move_alt;

  assign shadow_onehot = shadow_epoch ? 2'b10 : 2'b01;
  assign new_entry = {{(`DFC_EXE_W - `DFC_EXE_ALT - BKT_W) {1'b0}}, place_alt_reg, action, key};
  assign move_table = !free0_any;
  assign move_way = free0_any ? free0_way : free1_way;
  assign move_bucket = free0_any ? bucket0 : bucket1;
  assign move_alt = free0_any ? bucket1 : bucket0;
  assign moved_entry = {
    {(`DFC_EXE_W - `DFC_EXE_ALT - BKT_W) {1'b0}},
    move_alt,
    entry_reg[`DFC_EXE_ACT+:`DFC_ACT_W],
    entry_reg[`DFC_EXE_KEY+:`DFC_EX_KEY_W]
  };

  assign req_valid = (state_reg == X_SEARCH) || (state_reg == X_WRITE) || (state_reg == M_SCAN) ||
      (state_reg == M_READ) || (state_reg == M_SEARCH) || (state_reg == M_CLEAR) ||
      ((state_reg == M_WRITE) && (free0_any || free1_any)) || (mover_active && mover_req_valid);
  assign req_target = `DFC_TGT_EXACT;
  assign req_stage = stage_reg;
  assign req_mask = {`DFC_UPD_MASK_W{1'b0}};

  always @* begin
    req_op      = `DFC_UOP_EX_SEARCH;
    req_addr    = {`DFC_UPD_ADDR_W{1'b0}};
    req_vis_we  = 2'b00;
    req_vis_val = 2'b00;
    req_data    = {`DFC_UPD_DATA_W{1'b0}};
    case (state_reg)
      X_SEARCH: begin
        req_data[0+:`DFC_EX_KEY_W] = key;
      end
      X_WRITE: begin
        req_vis_we = shadow_onehot;
        req_vis_val = insert_reg ? shadow_onehot : 2'b00;
        req_data[0+:`DFC_EXE_W] = new_entry;
        if (place_stash_reg) begin
          req_op = insert_reg ? `DFC_UOP_EX_STASH_WR : `DFC_UOP_EX_STASH_VIS;
          req_addr[`DFC_UPD_EX_STASH+:`DFC_UPD_EX_STASH_W] = place_bucket_reg[`DFC_UPD_EX_STASH_W-1:0];
        end else begin
          req_op = insert_reg ? `DFC_UOP_EX_WRITE : `DFC_UOP_EX_VIS;
          req_addr[`DFC_UPD_EX_TABLE] = place_table_reg;
          req_addr[`DFC_UPD_EX_WAY+:`DFC_UPD_EX_WAY_W] = place_way_reg;
          req_addr[`DFC_UPD_EX_BUCKET+:`DFC_UPD_EX_BUCKET_W] = place_bucket_reg;
        end
      end
      M_READ: begin
        req_op = `DFC_UOP_EX_STASH_RD;
        req_addr[`DFC_UPD_EX_STASH+:`DFC_UPD_EX_STASH_W] = stash_index_reg;
      end
      M_SEARCH: begin
        req_data[0+:`DFC_EX_KEY_W] = entry_reg[`DFC_EXE_KEY+:`DFC_EX_KEY_W];
      end
      M_WRITE: begin
        req_op = `DFC_UOP_EX_WRITE;
        req_addr[`DFC_UPD_EX_TABLE] = move_table;
        req_addr[`DFC_UPD_EX_WAY+:`DFC_UPD_EX_WAY_W] = move_way;
        req_addr[`DFC_UPD_EX_BUCKET+:`DFC_UPD_EX_BUCKET_W] = move_bucket;
        req_vis_we = 2'b11;
        req_vis_val = 2'b11;
        req_data[0+:`DFC_EXE_W] = moved_entry;
      end
      X_MOVE: begin
        req_op = mover_req_op;
        req_addr = mover_req_addr;
        req_vis_we = mover_req_vis_we;
        req_vis_val = mover_req_vis_val;
        req_data[0+:`DFC_EXE_W] = mover_req_entry;
      end
      M_CLEAR: begin
        req_op = `DFC_UOP_EX_STASH_VIS;
        req_addr[`DFC_UPD_EX_STASH+:`DFC_UPD_EX_STASH_W] = stash_index_reg;
        req_vis_we = 2'b11;
        req_vis_val = 2'b00;
      end
      default: begin
      end
    endcase
  end

  assign done   = (state_reg == X_DONE);
  assign status = status_reg;
  assign info   = info_reg;

endmodule
