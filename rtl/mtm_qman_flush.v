// Malaga-TM queue flush and host sequencer

`include "mtm_defs.vh"

module mtm_qman_flush #(
    parameter QUEUE_W = `MTM_QUEUE_W
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire datapath_rst_n,
    input wire ready,

    input  wire                    host_req_valid,
    output wire                    host_req_ready,
    input  wire [`MTM_TABLE_W-1:0] host_req_table,
    input  wire [   `MTM_OP_W-1:0] host_req_op,
    input  wire [`MTM_FIELD_W-1:0] host_req_field,
    input  wire [            15:0] host_req_index,
    output wire                    host_rsp_valid,
    output wire [   `MTM_RC_W-1:0] host_rsp_code,
    output wire [            63:0] host_rsp_data,

    output wire                    host_request,
    input  wire                    host_issue,
    output wire [             2:0] host_cmd,
    output wire [     QUEUE_W-1:0] host_queue,
    output wire [`MTM_FIELD_W-1:0] host_field,

    input wire                 flush_set,
    input wire                 remove_done,
    input wire                 resume_answered,
    input wire                 resume_wait,
    input wire [  QUEUE_W-1:0] stage_queue,
    input wire                 pipeline_idle,
    input wire                 events_empty,
    input wire                 stage_rsp_valid,
    input wire [`MTM_RC_W-1:0] stage_rsp_code,
    input wire [         63:0] stage_rsp_data,

    output wire               removing,
    output wire [QUEUE_W-1:0] remove_queue,
    output wire               hold,

    output wire               fq_block_valid,
    input  wire               fq_block_ready,
    output wire [QUEUE_W-1:0] fq_block_queue,
    input  wire               fq_ack_valid,
    input  wire [QUEUE_W-1:0] fq_ack_queue,
    output wire               fq_resume_valid,
    input  wire               fq_resume_ready,
    output wire [QUEUE_W-1:0] fq_resume_queue
);

  localparam NUM_QUEUES = 1 << QUEUE_W;

  // Host commands, encoded as the pipeline takes them
  localparam [2:0] CMD_READ = 3'd3;
  localparam [2:0] CMD_FLUSH = 3'd4;
  localparam [2:0] CMD_RESUME = 3'd5;

  // Host sequencer
  localparam [2:0] HOST_IDLE = 3'd0;
  localparam [2:0] HOST_DRAIN = 3'd1;
  localparam [2:0] HOST_BLOCK = 3'd2;
  localparam [2:0] HOST_ACK = 3'd3;
  localparam [2:0] HOST_ISSUE = 3'd4;
  localparam [2:0] HOST_WAIT = 3'd5;

  reg [2:0] host_state_reg;
  reg [2:0] host_cmd_reg;
  reg [QUEUE_W-1:0] host_queue_reg;
  reg [`MTM_FIELD_W-1:0] host_field_reg;
  reg block_valid_reg;
  reg resume_wait_reg;
  reg resume_valid_reg;
  reg rsp_valid_reg;
  reg [`MTM_RC_W-1:0] rsp_code_reg;
  reg [63:0] rsp_data_reg;
  reg hold_reg;

  // Background removal of a flushed queue
  reg removing_reg;
  reg [QUEUE_W-1:0] remove_queue_reg;

  wire host_table_ok = host_req_table == `MTM_TBL_QUEUE_STATE;
  wire host_index_ok = host_req_index < NUM_QUEUES;
  wire host_read_field_ok = host_req_field == `MTM_FLD_QS_PACKETS ||
                            host_req_field == `MTM_FLD_QS_BYTES ||
                            host_req_field == `MTM_FLD_QS_FLAGS;
  // Take no request in the cycle of dp_rst, which would drop it unanswered
  wire host_take = host_req_valid && host_state_reg == HOST_IDLE && !dp_rst;
  wire resume_done = resume_valid_reg && fq_resume_ready;
  wire resume_clear = resume_wait_reg && !resume_valid_reg && events_empty && pipeline_idle;

  // Track removal and the resume hold
  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      removing_reg     <= 1'b0;
      remove_queue_reg <= {QUEUE_W{1'b0}};
      hold_reg         <= 1'b0;
      resume_wait_reg  <= 1'b0;
      resume_valid_reg <= 1'b0;
    end else begin
      if (flush_set) begin
        removing_reg     <= 1'b1;
        remove_queue_reg <= stage_queue;
      end else if (remove_done && stage_queue == remove_queue_reg) begin
        removing_reg <= 1'b0;
      end

      // Run a resume alone, so that no later event overtakes it
      if (host_issue && host_cmd_reg == CMD_RESUME) begin
        hold_reg <= 1'b1;
      end
      if (resume_answered) begin
        hold_reg <= 1'b0;
      end
      if (resume_wait) begin
        resume_wait_reg <= 1'b1;
      end
      if (resume_clear) begin
        resume_valid_reg <= 1'b1;
      end
      if (resume_done) begin
        resume_valid_reg <= 1'b0;
        resume_wait_reg  <= 1'b0;
        hold_reg         <= 1'b0;
      end
    end
  end

  // Step through host commands
  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg  <= HOST_IDLE;
      host_cmd_reg    <= CMD_READ;
      host_queue_reg  <= {QUEUE_W{1'b0}};
      host_field_reg  <= {`MTM_FIELD_W{1'b0}};
      block_valid_reg <= 1'b0;
      rsp_valid_reg   <= 1'b0;
      rsp_code_reg    <= `MTM_RC_OK;
      rsp_data_reg    <= 64'd0;
    end else begin
      rsp_valid_reg <= 1'b0;
      if (dp_rst) begin
        // Answer a command cut off by the datapath reset
        host_state_reg  <= HOST_IDLE;
        block_valid_reg <= 1'b0;
        if (host_state_reg != HOST_IDLE) begin
          rsp_valid_reg <= 1'b1;
          rsp_code_reg  <= `MTM_RC_BUSY;
          rsp_data_reg  <= 64'd0;
        end
      end else begin
        case (host_state_reg)
          HOST_IDLE: begin
            if (host_take) begin
              host_queue_reg <= host_req_index[QUEUE_W-1:0];
              host_field_reg <= host_req_field;
              rsp_data_reg   <= 64'd0;
              if (!ready) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BUSY;
              end else if (!host_table_ok) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_TABLE;
              end else if (!host_index_ok) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_INDEX;
              end else if (host_req_op == `MTM_OP_READ) begin
                if (host_read_field_ok) begin
                  host_cmd_reg   <= CMD_READ;
                  host_state_reg <= HOST_ISSUE;
                end else begin
                  rsp_valid_reg <= 1'b1;
                  rsp_code_reg  <= `MTM_RC_BAD_FIELD;
                end
              end else if (host_req_op == `MTM_OP_WRITE) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_FIELD;
              end else if (host_req_op == `MTM_OP_FLUSH) begin
                host_cmd_reg   <= CMD_FLUSH;
                host_state_reg <= HOST_DRAIN;
              end else if (host_req_op == `MTM_OP_RESUME) begin
                host_cmd_reg   <= CMD_RESUME;
                host_state_reg <= HOST_ISSUE;
              end else begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_OP;
              end
            end
          end

          HOST_DRAIN: begin
            // Wait for the removal of another flushed queue to finish
            if (!removing_reg || remove_queue_reg == host_queue_reg) begin
              block_valid_reg <= 1'b1;
              host_state_reg  <= HOST_BLOCK;
            end
          end

          HOST_BLOCK: begin
            if (fq_block_ready) begin
              block_valid_reg <= 1'b0;
              host_state_reg  <= (fq_ack_valid && fq_ack_queue == host_queue_reg) ? HOST_ISSUE :
                  HOST_ACK;
            end
          end

          HOST_ACK: begin
            if (fq_ack_valid && fq_ack_queue == host_queue_reg) begin
              host_state_reg <= HOST_ISSUE;
            end
          end

          HOST_ISSUE: begin
            if (host_issue) begin
              host_state_reg <= HOST_WAIT;
            end
          end

          default: begin
            if (stage_rsp_valid) begin
              rsp_valid_reg  <= 1'b1;
              rsp_code_reg   <= stage_rsp_code;
              rsp_data_reg   <= stage_rsp_data;
              host_state_reg <= HOST_IDLE;
            end else if (resume_done) begin
              rsp_valid_reg  <= 1'b1;
              rsp_code_reg   <= `MTM_RC_OK;
              rsp_data_reg   <= 64'd0;
              host_state_reg <= HOST_IDLE;
            end
          end
        endcase
      end
    end
  end

  assign host_req_ready = host_take;
  assign host_rsp_valid = rsp_valid_reg;
  assign host_rsp_code = rsp_code_reg;
  assign host_rsp_data = rsp_data_reg;
  assign host_request = host_state_reg == HOST_ISSUE;
  assign host_cmd = host_cmd_reg;
  assign host_queue = host_queue_reg;
  assign host_field = host_field_reg;
  assign removing = removing_reg;
  assign remove_queue = remove_queue_reg;
  assign hold = hold_reg;
  assign fq_block_valid = block_valid_reg;
  assign fq_block_queue = host_queue_reg;
  assign fq_resume_valid = resume_valid_reg;
  assign fq_resume_queue = host_queue_reg;

endmodule
