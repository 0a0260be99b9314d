// Free list proof harness

module mtm_freelist_formal #(
    parameter integer IDX_W        = 4,
    parameter integer PREFETCH     = 4,
    parameter integer RETURN_DEPTH = 2
) (
    input wire             clk,
    input wire             take,
    input wire             grant,
    input wire             answer,
    input wire             add,
    input wire [IDX_W-1:0] pick,
    input wire             offer
);

  localparam integer COUNT = 1 << IDX_W;
  localparam integer COUNT_W = IDX_W + 1;

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire               init_done;
  wire               fatal;
  wire [COUNT_W-1:0] free_count;
  wire               m_valid;
  wire [  IDX_W-1:0] m_index;
  wire               s_ready;
  wire               mem_req_valid;
  wire               mem_req_write;
  wire [  IDX_W-1:0] mem_req_addr;
  wire [  IDX_W-1:0] mem_req_link;

  reg                offering_reg;
  reg  [  IDX_W-1:0] chain_head_reg;
  reg  [  IDX_W-1:0] chain_tail_reg;
  reg  [COUNT_W-1:0] chain_count_reg;
  reg                pending_reg;
  reg  [  IDX_W-1:0] pending_link_reg;

  mtm_freelist #(
      .IDX_W       (IDX_W),
      .COUNT       (COUNT),
      .PREFETCH    (PREFETCH),
      .RETURN_DEPTH(RETURN_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .m_valid      (m_valid),
      .m_ready      (take),
      .m_index      (m_index),
      .s_valid      (offering_reg),
      .s_ready      (s_ready),
      .s_head       (chain_head_reg),
      .s_tail       (chain_tail_reg),
      .s_count      (chain_count_reg),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(grant),
      .mem_req_write(mem_req_write),
      .mem_req_addr (mem_req_addr),
      .mem_req_link (mem_req_link),
      .mem_rsp_valid(pending_reg && answer),
      .mem_rsp_link (pending_link_reg),
      .mem_rsp_error(1'b0)
  );

  wire m_fire = m_valid && take;
  wire s_fire = offering_reg && s_ready;
  wire mem_fire = mem_req_valid && grant;

  // Keep the link RAM, answering each read on a later cycle
  reg [IDX_W-1:0] link[0:COUNT-1];
  reg [COUNT-1:0] held_reg;
  reg [COUNT-1:0] member_reg;
  wire chain_add = rst_n && init_done && add && !offering_reg && held_reg[pick] &&
      !member_reg[pick];

  always @(posedge clk) begin
    if (mem_fire && mem_req_write) begin
      link[mem_req_addr] <= mem_req_link;
    end
    if (chain_add && chain_count_reg != 0) begin
      link[chain_tail_reg] <= pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (mem_fire && !mem_req_write) begin
      pending_reg      <= 1'b1;
      pending_link_reg <= link[mem_req_addr];
    end else if (answer) begin
      pending_reg <= 1'b0;
    end
  end

  // Hold indexes, link some of them into a chain and return it
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= {COUNT{1'b0}};
      member_reg      <= {COUNT{1'b0}};
      offering_reg    <= 1'b0;
      chain_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (m_fire) begin
        held_reg[m_index] <= 1'b1;
      end
      if (chain_add) begin
        member_reg[pick] <= 1'b1;
        chain_tail_reg   <= pick;
        chain_count_reg  <= chain_count_reg + 1'b1;
        if (chain_count_reg == 0) begin
          chain_head_reg <= pick;
        end
      end
      if (offer && chain_count_reg != 0) begin
        offering_reg <= 1'b1;
      end
      if (s_fire) begin
        held_reg        <= (held_reg & ~member_reg) | (m_fire ? ({{(COUNT - 1) {1'b0}}, 1'b1} << m_index) : {COUNT{1'b0}});
        member_reg <= {COUNT{1'b0}};
        offering_reg <= 1'b0;
        chain_count_reg <= {COUNT_W{1'b0}};
      end
    end
  end

  // Show how far the depth reaches: an index handed out again, a long chain returned
  reg [COUNT-1:0] handed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      handed_reg <= {COUNT{1'b0}};
    end else if (m_fire) begin
      handed_reg[m_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (m_fire && handed_reg[m_index]);
      cover (s_fire && chain_count_reg >= 3);
    end
  end

  // Count the held indexes
  reg [COUNT_W-1:0] held_count;
  integer index;
  always @(*) begin
    held_count = {COUNT_W{1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      held_count = held_count + held_reg[index];
    end
  end

  // Check ownership
  always @(posedge clk) begin
    if (rst_n) begin
      if (init_done) begin
        assert (free_count + held_count == COUNT);
      end
      if (m_fire) begin
        assert (!held_reg[m_index]);
      end
      if (init_done && mem_fire && mem_req_write) begin
        assert (!held_reg[mem_req_addr]);
      end
      assert (!fatal);
    end
  end

endmodule
