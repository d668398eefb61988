// APB4 master; one driver process serves a request queue so that callers stay small
module oxl_tb_apb
  import oxl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  typedef struct {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
  } request_t;

  request_t           requests        [$];
  logic        [31:0] result_data     [int unsigned];
  logic               result_error    [int unsigned];
  int unsigned        issued;
  int unsigned        completed;
  int unsigned        wait_errors;
  string              wait_error_text;

  // Writes to CTRL, COMMIT, REF_CFG and HIT_LIMIT hold PREADY low while the programming limits
  // are checked, and every other access has no wait state
  localparam int unsigned CHECKED_WAITS = 16;
  int unsigned        last_waits;

  function automatic int unsigned expected_waits(request_t request);
    if (!request.write) return 0;
    case (request.addr)
      12'h004, 12'h00C, 12'h030, 12'h04C: return CHECKED_WAITS;
      default: return 0;
    endcase
  endfunction

  function automatic void wait_error(string text);
    if (wait_errors == 0) wait_error_text = text;
    wait_errors++;
  endfunction

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } state_e;

  state_e      state;
  request_t    current;
  int unsigned waited;

  assign pprot = 3'd0;

  // Setup, access, then one idle cycle between transfers. With back_to_back set, a queued
  // transfer starts its setup phase in the cycle after the access phase instead.
  bit back_to_back = 0;

  task start_next();
    current = requests.pop_front();
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= current.write;
    paddr <= current.addr;
    pwdata <= current.write ? current.data : 32'd0;
    pstrb <= current.write ? current.strb : 4'd0;
    state <= APB_SETUP;
  endtask

  always @(posedge clk) begin
    case (state)
      APB_SETUP: begin
        penable <= 1'b1;
        state   <= APB_ACCESS;
        waited = 0;
      end
      APB_ACCESS: begin
        if (pready) begin
          if (waited != expected_waits(current))
            wait_error($sformatf("%s of offset 0x%03h took %0d wait states, expected %0d",
                                 current.write ? "write" : "read", current.addr, waited,
                                 expected_waits(current)));
          last_waits = waited;
          result_data[completed]  = prdata;
          result_error[completed] = pslverr;
          completed++;
          if (back_to_back && requests.size() != 0) begin
            start_next();
          end else begin
            psel <= 1'b0;
            penable <= 1'b0;
            state <= APB_IDLE;
          end
        end else begin
          waited++;
          if (waited == expected_waits(current) + 1)
            wait_error($sformatf("PREADY low for more than %0d wait states at offset 0x%03h",
                                 expected_waits(current), current.addr));
        end
      end
      default: begin
        if (rst_n && requests.size() != 0) begin
          start_next();
        end else begin
          psel <= 1'b0;
          penable <= 1'b0;
        end
      end
    endcase
  end

  initial begin
    state = APB_IDLE;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  end

  // Requests go in and results come out at the falling edge, away from the driver's rising
  // edge, so that a transfer starts and ends in the same cycle whatever order the simulator
  // runs the caller and the driver in
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] read_data, output logic error);
    int unsigned ticket;
    @(negedge clk);
    ticket = issued++;
    requests.push_back('{write, addr, data, strb});
    do @(negedge clk); while (completed <= ticket);
    read_data = result_data[ticket];
    error = result_error[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic write_err(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic error);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic error;
    transfer(1'b0, addr, 32'd0, 4'd0, data, error);
  endtask

  task automatic read_err(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic error);
    transfer(1'b0, addr, 32'd0, 4'd0, data, error);
  endtask

endmodule
