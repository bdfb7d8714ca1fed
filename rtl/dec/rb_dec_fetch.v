// Decoder soft-word reader
module rb_dec_fetch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] rg_ch_enable_i,
    // item to read
    input  wire        fe_start_i,
    input  wire        fe_marker_i,
    input  wire [ 5:0] fe_ch_i,
    input  wire [ 7:0] fe_word_i,
    input  wire        fe_final_i,
    input  wire        fe_kill_i,
    input  wire        fe_free_en_i,
    input  wire [10:0] fe_free_ptr_i,
    output wire        fe_active_o,
    output wire        fe_done_o,
    // soft buffer read ports
    output wire [ 1:0] dc_rd_req_o,
    output wire [ 9:0] dc_rd_ch_o,
    output wire [15:0] dc_rd_addr_o,
    input  wire [ 1:0] ln_rd_gnt_i,
    input  wire [ 1:0] ln_rd_valid_i,
    input  wire [63:0] ln_rd_data_i,
    // soft words to the ACS
    output wire        sw_valid_o,
    output wire [31:0] sw_data_o,
    input  wire        sw_pop_i,
    // free pointer once every read of an item has returned
    output wire [ 1:0] dc_free_valid_o,
    output wire [ 9:0] dc_free_ch_o,
    output wire [21:0] dc_free_ptr_o
);

  `include "rb_defs.vh"

  localparam DEPTH = 8;
  localparam ADDR_W = 3;
  localparam integer WORDS_FULL_N = (RB_CHUNK + RB_OVERLAP) / RB_BUF_WORD_STEPS;
  localparam integer WORDS_FINAL_N = (RB_CHUNK + RB_TAIL + RB_BUF_WORD_STEPS - 1) /
      RB_BUF_WORD_STEPS;
  localparam [6:0] WORDS_FULL = WORDS_FULL_N[6:0];
  localparam [6:0] WORDS_FINAL = WORDS_FINAL_N[6:0];

  // request state
  reg               active_q;
  reg               req_q;
  reg               fake_q;
  reg               lane_q;
  reg  [       4:0] lch_q;
  reg  [       7:0] addr_q;
  reg  [       6:0] left_q;
  reg               kill_q;
  wire              kill_now;
  reg               free_en_q;
  reg  [      10:0] free_ptr_q;
  wire              grant;
  wire              last_grant;
  wire              marker_pass;
  wire              can_request;

  // returns in flight, two clocks after the grant
  reg  [       1:0] flight_q;
  reg  [       1:0] flight_last_q;
  reg  [       1:0] flight_free_q;
  reg  [       1:0] flight_fake_q;
  reg  [       5:0] flight_ch_q   [      0:1];
  reg  [      10:0] flight_ptr_q  [      0:1];
  reg               post_q;
  reg  [       5:0] post_ch_q;
  reg  [      10:0] post_ptr_q;
  wire              free_en_now;
  wire [       2:0] flight_count;

  // word queue
  reg  [      31:0] mem_q         [0:DEPTH-1];
  reg  [ADDR_W-1:0] wr_ptr_q;
  reg  [ADDR_W-1:0] rd_ptr_q;
  reg  [  ADDR_W:0] count_q;
  wire              push;
  wire [      31:0] push_data;
  wire              pop;
  wire [  ADDR_W:0] reserved;

  // issue a request when the queue has room for every word in flight
  assign flight_count = {2'b00, flight_q[0]} + {2'b00, flight_q[1]};
  assign reserved = count_q + {1'b0, flight_count} + {3'b000, req_q};
  assign can_request = active_q && (left_q != 7'd0) && (reserved < DEPTH);
  // A chunk of a disabled channel stops reading its buffer and gets zero words instead, so the
  // ACS still finishes it and a restarted channel is never read for the old burst. A request
  // already posted is still held until the lane grants it.
  assign kill_now = kill_q || !rg_ch_enable_i[{lane_q, lch_q}];
  assign grant = req_q && (fake_q || ln_rd_gnt_i[lane_q]);
  assign last_grant = grant && (left_q == 7'd0);
  assign marker_pass = fe_start_i && fe_marker_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      req_q    <= 1'b0;
      fake_q   <= 1'b0;
      lane_q   <= 1'b0;
      lch_q    <= 5'd0;
      addr_q   <= 8'd0;
      left_q   <= 7'd0;
      kill_q   <= 1'b0;
      free_en_q <= 1'b0;
      free_ptr_q <= 11'd0;
    end else begin
      if (fe_start_i && !fe_marker_i) begin
        active_q   <= 1'b1;
        kill_q     <= fe_kill_i || !rg_ch_enable_i[fe_ch_i];
        lane_q     <= fe_ch_i[5];
        lch_q      <= fe_ch_i[4:0];
        addr_q     <= fe_word_i;
        left_q     <= fe_final_i ? WORDS_FINAL : WORDS_FULL;
        free_en_q  <= fe_free_en_i && rg_ch_enable_i[fe_ch_i];
        free_ptr_q <= fe_free_ptr_i;
      end else begin
        if (last_grant) begin
          active_q <= 1'b0;
        end
        if (!rg_ch_enable_i[{lane_q, lch_q}]) begin
          kill_q    <= 1'b1;
          free_en_q <= 1'b0;
        end
      end

      // hold a request until it is granted
      if (grant) begin
        addr_q <= addr_q + 8'd1;
      end
      if (can_request && (!req_q || grant)) begin
        req_q  <= 1'b1;
        fake_q <= kill_now;
        left_q <= left_q - 7'd1;
      end else if (grant) begin
        req_q <= 1'b0;
      end
    end
  end

  // track returns so the item is complete when its last word is back
  assign free_en_now = marker_pass ? (fe_free_en_i && rg_ch_enable_i[fe_ch_i]) :
                       (free_en_q && rg_ch_enable_i[{lane_q, lch_q}]);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q      <= 2'b00;
      flight_last_q <= 2'b00;
      flight_free_q <= 2'b00;
      flight_fake_q <= 2'b00;
    end else begin
      flight_fake_q <= {flight_fake_q[0], grant && fake_q};
      flight_q <= {flight_q[0], grant || marker_pass};
      flight_last_q <= {flight_last_q[0], last_grant || marker_pass};
      flight_free_q <= {
        flight_free_q[0] && rg_ch_enable_i[flight_ch_q[0]],
        (last_grant || marker_pass) && free_en_now
      };
    end
  end
  always @(posedge clk) begin
    flight_ch_q[0]  <= marker_pass ? fe_ch_i : {lane_q, lch_q};
    flight_ptr_q[0] <= marker_pass ? fe_free_ptr_i : free_ptr_q;
    flight_ch_q[1]  <= flight_ch_q[0];
    flight_ptr_q[1] <= flight_ptr_q[0];
  end

  // post the free pointer of a channel that is still enabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q     <= 1'b0;
      post_ch_q  <= 6'd0;
      post_ptr_q <= 11'd0;
    end else begin
      post_q <= flight_q[1] && flight_last_q[1] && flight_free_q[1] &&
                rg_ch_enable_i[flight_ch_q[1]];
      if (flight_q[1] && flight_last_q[1]) begin
        post_ch_q  <= flight_ch_q[1];
        post_ptr_q <= flight_ptr_q[1];
      end
    end
  end

  // queue the returned words
  assign push = (|ln_rd_valid_i) || flight_fake_q[1];
  assign push_data = flight_fake_q[1] ? 32'd0 :
                     ln_rd_valid_i[1] ? ln_rd_data_i[32+:32] : ln_rd_data_i[0+:32];
  assign pop = sw_pop_i && (count_q != 0);

  always @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
    end
  end

  assign fe_active_o = active_q;
  assign fe_done_o = last_grant || marker_pass;
  assign dc_rd_req_o = {req_q && !fake_q && lane_q, req_q && !fake_q && !lane_q};
  assign dc_rd_ch_o = {lch_q, lch_q};
  assign dc_rd_addr_o = {addr_q, addr_q};
  assign sw_valid_o = (count_q != 0);
  assign sw_data_o = mem_q[rd_ptr_q];
  assign dc_free_valid_o = {post_q && post_ch_q[5], post_q && !post_ch_q[5]};
  assign dc_free_ch_o = {post_ch_q[4:0], post_ch_q[4:0]};
  assign dc_free_ptr_o = {post_ptr_q, post_ptr_q};

endmodule
