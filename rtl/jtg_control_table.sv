`include "jtg_assert.svh"

module jtg_control_table
  import jtg_pkg::*;
  import jtg_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_done_i,
    input  logic                            command_i,
    input  reg_data_t                       command_word_i,
    input  logic       [TableIndexBits-1:0] index_i,
    input  logic       [ TableDataBits-1:0] data_i,
    output reg_data_t                       command_word_o,
    output logic                            busy_o,
    output logic                            error_set_o,
    output logic                            read_valid_o,
    output logic       [ TableDataBits-1:0] read_data_o,
    output table_req_t                      sched_req_o   [NUM_PORTS],
    input  table_rsp_t                      sched_rsp_i   [NUM_PORTS],
    output table_req_t                      checker_req_o [NUM_PORTS],
    input  table_rsp_t                      checker_rsp_i [NUM_PORTS],
    output table_req_t                      stats_req_o   [NUM_PORTS],
    input  table_rsp_t                      stats_rsp_i   [NUM_PORTS]
);

  localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT);
  localparam int unsigned FlowCount = NUM_PORTS * FLOWS_PER_PORT;
  localparam int unsigned HistEntries = NUM_PORTS * HistBins;
  localparam int unsigned PortCounterEntries = NUM_PORTS * NumPortCounters;
  localparam int unsigned PortCounterIdBits = $clog2(NumPortCounters);
  localparam int unsigned Targets = 3 * NUM_PORTS;

  typedef logic [TableIndexBits-1:0] index_t;

  // owner groups within the target mask
  localparam int unsigned SchedGroup = 0;
  localparam int unsigned CheckerGroup = 1;
  localparam int unsigned StatsGroup = 2;

  typedef struct packed {
    logic known;
    logic in_range;
    logic writable;
    logic broadcast;
    logic [1:0] group;
    port_t port;
    index_t local_index;
  } route_t;

  function automatic route_t route(logic [TableCmdTableBits-1:0] code, index_t index);
    route_t result;
    result = '{
        known: 1'b1,
        in_range: 1'b0,
        writable: 1'b0,
        broadcast: 1'b0,
        group: 2'(SchedGroup),
        port: '0,
        local_index: index
    };
    case (code)
      TableTxFlow, TableSlip, TableRxFlow, TableStatsLive, TableStatsSnap: begin
        result.in_range = ({16'b0, index} < 32'(FlowCount));
        result.port = port_t'(index >> FlowBits);
        result.local_index = index & index_t'(FLOWS_PER_PORT - 1);
        result.writable = (code == TableTxFlow) || (code == TableRxFlow);
        if (code == TableRxFlow) begin
          result.group = 2'(CheckerGroup);
        end else if (code == TableStatsLive || code == TableStatsSnap) begin
          result.group = 2'(StatsGroup);
        end
      end
      TableProfile: begin
        result.in_range  = ({16'b0, index} < 32'(TableIndexLimit));
        result.writable  = ({16'b0, index} < 32'(NumProfiles));
        result.broadcast = 1'b1;
      end
      TableHistSnap, TableHistLive: begin
        result.in_range = ({16'b0, index} < 32'(HistEntries));
        result.port = port_t'(index >> HistBinBits);
        result.local_index = index & index_t'(HistBins - 1);
        result.group = 2'(StatsGroup);
      end
      TablePortCnt, TablePortSnap: begin
        result.in_range = ({16'b0, index} < 32'(PortCounterEntries));
        result.port = port_t'(index >> PortCounterIdBits);
        result.local_index = index & index_t'(NumPortCounters - 1);
        result.group = 2'(StatsGroup);
      end
      default: result.known = 1'b0;
    endcase
    return result;
  endfunction

  // command register
  logic [TableCmdTableBits-1:0] table_q;
  logic write_q;
  logic error_q;
  logic busy_q;
  logic issue_pending_q;
  logic waiting_q;
  logic [Targets-1:0] targets_q;
  logic [Targets-1:0] wait_q;
  logic [Targets-1:0] valid_q;
  logic [TableCmdTableBits-1:0] command_table;
  logic command_write;
  route_t command_route;
  logic command_accept;
  logic command_reject;
  logic [Targets-1:0] command_targets;

  table_e request_table_q;
  logic request_write_q;
  index_t request_index_q;
  logic [TableDataBits-1:0] request_data_q;

  assign command_table  = command_word_i[TableCmdTableLsb+:TableCmdTableBits];
  assign command_write  = command_word_i[TableCmdWrite];
  assign command_route  = route(command_table, index_i);
  assign command_reject = command_i && (busy_q || !command_route.known || !command_route.in_range);
  assign command_accept = command_i && !command_reject;

  // owners of the operation, none for a write to a read-only entry
  always_comb begin
    command_targets = '0;
    if (command_route.in_range && (!command_write || command_route.writable)) begin
      if (command_route.broadcast && command_write) begin
        command_targets[SchedGroup*NUM_PORTS+:NUM_PORTS] = '1;
      end else begin
        command_targets[int'(command_route.group)*NUM_PORTS+int'(command_route.port)] = 1'b1;
      end
    end
  end

  // responses
  logic [Targets-1:0] done_vector;
  logic [Targets-1:0] error_vector;
  logic [TableDataBits-1:0] response_data;
  logic [Targets-1:0] wait_d;
  logic complete;

  always_comb begin
    response_data = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      done_vector[SchedGroup*NUM_PORTS+p]    = sched_rsp_i[p].done;
      done_vector[CheckerGroup*NUM_PORTS+p]  = checker_rsp_i[p].done;
      done_vector[StatsGroup*NUM_PORTS+p]    = stats_rsp_i[p].done;
      error_vector[SchedGroup*NUM_PORTS+p]   = sched_rsp_i[p].error;
      error_vector[CheckerGroup*NUM_PORTS+p] = checker_rsp_i[p].error;
      error_vector[StatsGroup*NUM_PORTS+p]   = stats_rsp_i[p].error;
      if (sched_rsp_i[p].done && wait_q[SchedGroup*NUM_PORTS+p]) begin
        response_data = response_data | sched_rsp_i[p].data;
      end
      if (checker_rsp_i[p].done && wait_q[CheckerGroup*NUM_PORTS+p]) begin
        response_data = response_data | checker_rsp_i[p].data;
      end
      if (stats_rsp_i[p].done && wait_q[StatsGroup*NUM_PORTS+p]) begin
        response_data = response_data | stats_rsp_i[p].data;
      end
    end
  end

  assign wait_d   = wait_q & ~done_vector;

  // Complete when the last owner answers, or at once when there is no owner.
  assign complete = waiting_q && (wait_d == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q         <= '0;
      write_q         <= 1'b0;
      error_q         <= 1'b0;
      busy_q          <= 1'b0;
      issue_pending_q <= 1'b0;
      waiting_q       <= 1'b0;
      targets_q       <= '0;
      wait_q          <= '0;
      valid_q         <= '0;
      request_table_q <= TableTxFlow;
      request_write_q <= 1'b0;
      request_index_q <= '0;
      read_valid_o    <= 1'b0;
      error_set_o     <= 1'b0;
    end else begin
      valid_q      <= '0;
      read_valid_o <= 1'b0;
      error_set_o  <= command_reject;

      if (command_i && !busy_q) begin
        table_q <= command_table;
        write_q <= command_write;
        error_q <= command_reject;
      end else if (command_reject) begin
        error_q <= 1'b1;
      end

      // capture at the start
      if (command_accept) begin
        busy_q          <= 1'b1;
        issue_pending_q <= 1'b1;
        targets_q       <= command_targets;
        request_table_q <= table_e'(command_table);
        request_write_q <= command_write;
        request_index_q <= command_route.local_index;
      end

      // issue once the sweep is over
      if (issue_pending_q && init_done_i) begin
        issue_pending_q <= 1'b0;
        waiting_q       <= 1'b1;
        valid_q         <= targets_q;
        wait_q          <= targets_q;
      end

      if (waiting_q) begin
        wait_q <= wait_d;
        if ((done_vector & wait_q & error_vector) != '0) begin
          error_q     <= 1'b1;
          error_set_o <= 1'b1;
        end
        if (complete) begin
          waiting_q    <= 1'b0;
          busy_q       <= 1'b0;
          read_valid_o <= !request_write_q;
        end
      end
    end
  end

  // the payload is held while busy
  always_ff @(posedge clk_i) begin
    if (command_accept) begin
      request_data_q <= data_i;
    end
    if (waiting_q && !request_write_q && (done_vector & wait_q) != '0) begin
      read_data_o <= response_data;
    end
  end

  // requests
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
    assign sched_req_o[p] = '{
            valid: valid_q[SchedGroup*NUM_PORTS+p],
            table_id: request_table_q,
            write: request_write_q,
            index: request_index_q,
            data: request_data_q
        };
    assign checker_req_o[p] = '{
            valid: valid_q[CheckerGroup*NUM_PORTS+p],
            table_id: request_table_q,
            write: request_write_q,
            index: request_index_q,
            data: request_data_q
        };
    assign stats_req_o[p] = '{
            valid: valid_q[StatsGroup*NUM_PORTS+p],
            table_id: request_table_q,
            write: request_write_q,
            index: request_index_q,
            data: request_data_q
        };
  end

  always_comb begin
    command_word_o = '0;
    command_word_o[TableCmdTableLsb+:TableCmdTableBits] = table_q;
    command_word_o[TableCmdWrite] = write_q;
    command_word_o[TableCmdError] = error_q;
    command_word_o[TableCmdBusy] = busy_q;
  end

  assign busy_o = busy_q;

  // invariants
  `JTG_ASSERT_STATIC(FlowsPowerOfTwo, FLOWS_PER_PORT == (1 << FlowBits))
  `JTG_ASSERT_STATIC(PortsInRange, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `JTG_ASSERT(AnswerOnlyWhenAsked, (done_vector & ~wait_q) == '0)
  `JTG_ASSERT(OneReader, waiting_q && !request_write_q |-> $onehot0(wait_q))
  `JTG_ASSERT(IssueAfterSweep, valid_q != '0 |-> $past(init_done_i))
  `JTG_ASSERT(BusyWhileWaiting, waiting_q || issue_pending_q |-> busy_q)
  `JTG_ASSERT_KNOWN(ControlKnown, {command_i, busy_q, waiting_q, valid_q})

endmodule
