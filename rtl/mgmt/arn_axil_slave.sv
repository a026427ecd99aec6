// =============================================================================
// arn_axil_slave.sv : AXI4-Lite slave, one write and one read
// =============================================================================

module arn_axil_slave
  import arn_pkg::*;
(
  input  logic        core_clk,
  input  logic        core_rst_n,
  input  logic        init_done,

  input  logic [23:0] s_axil_awaddr,
  input  logic        s_axil_awvalid,
  output logic        s_axil_awready,
  input  logic [31:0] s_axil_wdata,
  input  logic [ 3:0] s_axil_wstrb,
  input  logic        s_axil_wvalid,
  output logic        s_axil_wready,
  output logic [ 1:0] s_axil_bresp,
  output logic        s_axil_bvalid,
  input  logic        s_axil_bready,
  input  logic [23:0] s_axil_araddr,
  input  logic        s_axil_arvalid,
  output logic        s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [ 1:0] s_axil_rresp,
  output logic        s_axil_rvalid,
  input  logic        s_axil_rready,

  // one access at a time to the decoder
  output logic        axil_decode_start,
  output logic        axil_decode_write,
  output logic [23:0] axil_decode_addr,
  output logic [31:0] axil_decode_wdata,
  output logic        axil_decode_full_strobe,
  input  logic        decode_axil_done,
  input  logic [ 1:0] decode_axil_resp,
  input  logic [31:0] decode_axil_rdata
);

  // ---------------------------------------------------------------------------
  // Address and data capture
  // ---------------------------------------------------------------------------
  logic        aw_ready_q;
  logic        w_ready_q;
  logic        ar_ready_q;
  logic        aw_held_q;
  logic        w_held_q;
  logic        ar_held_q;
  logic [23:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic [23:0] ar_addr_q;
  logic        b_valid_q;
  logic [ 1:0] b_resp_q;
  logic        r_valid_q;
  logic [ 1:0] r_resp_q;
  logic [31:0] r_data_q;
  logic        busy_q;
  logic        busy_write_q;
  logic        write_issued_q;
  logic        read_issued_q;
  logic        last_write_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  logic aw_held_next;
  logic w_held_next;
  logic ar_held_next;

  assign aw_take = s_axil_awvalid && aw_ready_q;
  assign w_take  = s_axil_wvalid && w_ready_q;
  assign ar_take = s_axil_arvalid && ar_ready_q;
  assign b_take  = b_valid_q && s_axil_bready;
  assign r_take  = r_valid_q && s_axil_rready;

  assign aw_held_next = (aw_held_q || aw_take) && !b_take;
  assign w_held_next  = (w_held_q || w_take) && !b_take;
  assign ar_held_next = (ar_held_q || ar_take) && !r_take;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      ar_held_q  <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      aw_held_q  <= aw_held_next;
      w_held_q   <= w_held_next;
      ar_held_q  <= ar_held_next;
      aw_ready_q <= init_done && !aw_held_next;
      w_ready_q  <= init_done && !w_held_next;
      ar_ready_q <= init_done && !ar_held_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue, alternating when a write and a read both wait
  // ---------------------------------------------------------------------------
  logic write_waiting;
  logic read_waiting;
  logic issue_write;
  logic issue_read;

  assign write_waiting = aw_held_q && w_held_q && !write_issued_q;
  assign read_waiting  = ar_held_q && !read_issued_q;
  assign issue_write   = !busy_q && write_waiting && (!read_waiting || !last_write_q);
  assign issue_read    = !busy_q && read_waiting && !issue_write;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      busy_q         <= 1'b0;
      busy_write_q   <= 1'b0;
      write_issued_q <= 1'b0;
      read_issued_q  <= 1'b0;
      last_write_q   <= 1'b0;
    end else begin
      if (issue_write || issue_read) begin
        busy_q       <= 1'b1;
        busy_write_q <= issue_write;
        last_write_q <= issue_write;
      end else if (decode_axil_done) begin
        busy_q <= 1'b0;
      end
      if (issue_write) begin
        write_issued_q <= 1'b1;
      end else if (b_take) begin
        write_issued_q <= 1'b0;
      end
      if (issue_read) begin
        read_issued_q <= 1'b1;
      end else if (r_take) begin
        read_issued_q <= 1'b0;
      end
    end
  end

  assign axil_decode_start       = issue_write || issue_read;
  assign axil_decode_write       = issue_write;
  assign axil_decode_addr        = issue_write ? aw_addr_q : ar_addr_q;
  assign axil_decode_wdata       = w_data_q;
  assign axil_decode_full_strobe = (w_strb_q == 4'b1111);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= 2'b00;
      r_valid_q <= 1'b0;
      r_resp_q  <= 2'b00;
      r_data_q  <= '0;
    end else begin
      if (decode_axil_done && busy_q && busy_write_q) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= decode_axil_resp;
      end else if (b_take) begin
        b_valid_q <= 1'b0;
      end
      if (decode_axil_done && busy_q && !busy_write_q) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= decode_axil_resp;
        r_data_q  <= decode_axil_rdata;
      end else if (r_take) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_awready = aw_ready_q;
  assign s_axil_wready  = w_ready_q;
  assign s_axil_arready = ar_ready_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rresp   = r_resp_q;
  assign s_axil_rdata   = r_data_q;

endmodule
