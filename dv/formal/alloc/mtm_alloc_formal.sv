// Buffer allocator proof harness

`include "mtm_defs.vh"

module mtm_alloc_formal #(
    parameter BUF_W = 4
) (
    input wire             clk,
    input wire             take,
    input wire             add,
    input wire [BUF_W-1:0] pick,
    input wire             offer,
    input wire             offer_tail,
    input wire             read,
    input wire [BUF_W-1:0] read_buffer
);

  localparam COUNT = 1 << BUF_W;
  localparam CNT_W = `MTM_BUF_COUNT_W;

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire             init_done;
  wire             fatal;
  wire [  BUF_W:0] free_count;
  wire             ab_valid;
  wire [BUF_W-1:0] ab_buffer;
  wire             lw_ready;
  wire             cr_ready;
  wire             nb_req_ready;
  wire             nb_rsp_valid;
  wire [BUF_W-1:0] nb_rsp_next;
  wire             nb_rsp_error;

  reg              linking_reg;
  reg  [BUF_W-1:0] link_buffer_reg;
  reg  [BUF_W-1:0] link_next_reg;
  reg              offering_reg;
  reg              offer_tail_reg;
  reg  [BUF_W-1:0] chain_head_reg;
  reg  [BUF_W-1:0] chain_tail_reg;
  reg  [CNT_W-1:0] chain_count_reg;
  reg              reading_reg;
  reg  [BUF_W-1:0] read_buffer_reg;

  mtm_alloc #(
      .BUF_W(BUF_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst       (1'b0),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .ab_valid     (ab_valid),
      .ab_ready     (take),
      .ab_buffer    (ab_buffer),
      .lw_valid     (linking_reg),
      .lw_ready     (lw_ready),
      .lw_buffer    (link_buffer_reg),
      .lw_next      (link_next_reg),
      .cr_valid     (offering_reg),
      .cr_ready     (cr_ready),
      .cr_head      (chain_head_reg),
      .cr_count     (chain_count_reg),
      .cr_tail      (chain_tail_reg),
      .cr_tail_valid(offer_tail_reg),
      .nb_req_valid (reading_reg),
      .nb_req_ready (nb_req_ready),
      .nb_req_buffer(read_buffer_reg),
      .nb_rsp_valid (nb_rsp_valid),
      .nb_rsp_next  (nb_rsp_next),
      .nb_rsp_error (nb_rsp_error),
      .sc_req_valid (1'b0),
      .sc_req_ready (),
      .sc_req_index ({BUF_W{1'b0}}),
      .sc_rsp_valid (),
      .sc_rsp_single(),
      .sc_rsp_double(),
      .inject_arm   (1'b0),
      .inject_double(1'b0),
      .inject_done  (),
      .walk_error_valid (),
      .walk_error_buffer()
  );

  wire ab_fire = ab_valid && take;
  wire lw_fire = linking_reg && lw_ready;
  wire cr_fire = offering_reg && cr_ready;
  wire nb_fire = reading_reg && nb_req_ready;

  // Hold buffers, link some of them into a chain through lw_* and return it on cr_*
  reg [COUNT-1:0] held_reg;
  reg [COUNT-1:0] member_reg;
  reg [BUF_W-1:0] written[0:COUNT-1];
  reg [COUNT-1:0] written_valid_reg;
  wire chain_add = rst_n && init_done && add && !offering_reg && !linking_reg &&
      held_reg[pick] && !member_reg[pick];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg          <= {COUNT{1'b0}};
      member_reg        <= {COUNT{1'b0}};
      written_valid_reg <= {COUNT{1'b0}};
      linking_reg       <= 1'b0;
      offering_reg      <= 1'b0;
      chain_count_reg   <= {CNT_W{1'b0}};
    end else begin
      if (ab_fire) begin
        held_reg[ab_buffer]          <= 1'b1;
        written_valid_reg[ab_buffer] <= 1'b0;
      end
      if (chain_add) begin
        member_reg[pick] <= 1'b1;
        chain_tail_reg   <= pick;
        chain_count_reg  <= chain_count_reg + 1'b1;
        if (chain_count_reg == 0) begin
          chain_head_reg <= pick;
        end else begin
          linking_reg     <= 1'b1;
          link_buffer_reg <= chain_tail_reg;
          link_next_reg   <= pick;
        end
      end
      if (lw_fire) begin
        linking_reg                        <= 1'b0;
        written[link_buffer_reg]           <= link_next_reg;
        written_valid_reg[link_buffer_reg] <= 1'b1;
      end
      if (offer && chain_count_reg != 0 && !linking_reg && !offering_reg) begin
        offering_reg   <= 1'b1;
        offer_tail_reg <= offer_tail;
      end
      if (cr_fire) begin
        held_reg        <= (held_reg & ~member_reg) |
            (ab_fire ? ({{(COUNT - 1) {1'b0}}, 1'b1} << ab_buffer) : {COUNT{1'b0}});
        member_reg <= {COUNT{1'b0}};
        offering_reg <= 1'b0;
        chain_count_reg <= {CNT_W{1'b0}};
      end
    end
  end

  // Read the links of held buffers, three at most in flight, answered in order
  reg [BUF_W-1:0] expect_next[0:3];
  reg [3:0] expect_valid_reg;
  reg [1:0] expect_write_reg;
  reg [1:0] expect_read_reg;
  reg [2:0] reads_open_reg;
  wire [2:0] reads_open_next = reads_open_reg + nb_fire - nb_rsp_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg      <= 1'b0;
      expect_valid_reg <= 4'd0;
      expect_write_reg <= 2'd0;
      expect_read_reg  <= 2'd0;
      reads_open_reg   <= 3'd0;
    end else begin
      reads_open_reg <= reads_open_next;
      if (nb_fire || !reading_reg) begin
        reading_reg <= read && held_reg[read_buffer] && written_valid_reg[read_buffer] &&
            !offering_reg && reads_open_next < 3'd3;
        read_buffer_reg <= read_buffer;
      end
      if (nb_fire) begin
        expect_next[expect_write_reg]      <= written[read_buffer_reg];
        expect_valid_reg[expect_write_reg] <= 1'b1;
        expect_write_reg                   <= expect_write_reg + 2'd1;
      end
      if (nb_rsp_valid) begin
        expect_valid_reg[expect_read_reg] <= 1'b0;
        expect_read_reg                   <= expect_read_reg + 2'd1;
      end
    end
  end

  // Show how far the depth reaches: a buffer handed out again, a chain walked, a link read
  reg [COUNT-1:0] handed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      handed_reg <= {COUNT{1'b0}};
    end else if (ab_fire) begin
      handed_reg[ab_buffer] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (ab_fire && handed_reg[ab_buffer]);
      cover (cr_fire && !offer_tail_reg && chain_count_reg >= 3);
      cover (nb_rsp_valid);
    end
  end

  // Count the held buffers
  reg [BUF_W:0] held_count;
  integer index;
  always @(*) begin
    held_count = {(BUF_W + 1) {1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      held_count = held_count + held_reg[index];
    end
  end

  // Show that the depth reaches a state with every buffer held
  always @(posedge clk) begin
    if (rst_n) begin
      cover (held_count == COUNT);
    end
  end

  // Compare the free count with the buffers held a cycle earlier, because the allocator
  // registers handouts and returns before it counts them
  reg [BUF_W:0] held_before_reg;
  reg           counting_reg;
  always @(posedge clk) begin
    held_before_reg <= held_count;
    counting_reg    <= rst_n && init_done;
  end

  // Check ownership, the free count and the links read back
  always @(posedge clk) begin
    if (rst_n) begin
      if (counting_reg) begin
        assert (free_count + held_before_reg == COUNT);
      end
      if (ab_fire) begin
        assert (!held_reg[ab_buffer]);
      end
      if (nb_rsp_valid) begin
        assert (expect_valid_reg[expect_read_reg] && !nb_rsp_error &&
                nb_rsp_next == expect_next[expect_read_reg]);
      end
      assert (!fatal);
    end
  end

endmodule
