// Random read and write of one gmb_ram_sp against a model array

module tb_common_ram #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HotCount = 32;

  logic                        ram_en;
  logic                        ram_we;
  logic        [AddrWidth-1:0] ram_addr;
  logic        [    WIDTH-1:0] ram_wdata;
  logic        [    WIDTH-1:0] ram_rdata;

  logic        [    WIDTH-1:0] model_word   [   DEPTH];
  bit                          model_written[   DEPTH];
  logic        [AddrWidth-1:0] hot_addr     [HotCount];
  bit                          expect_valid;
  logic        [    WIDTH-1:0] expect_data;
  int unsigned                 cycle;

  gmb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Hot addresses span every tile, so reads often find written words.
  function automatic logic [AddrWidth-1:0] random_addr();
    if ($urandom_range(3) != 0) begin
      return hot_addr[$urandom_range(HotCount-1)];
    end
    return AddrWidth'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    for (int unsigned index = 0; index < HotCount; index++) begin
      hot_addr[index] = AddrWidth'($urandom_range(DEPTH - 1));
    end
    hot_addr[0] = '0;
    hot_addr[1] = AddrWidth'(DEPTH - 1);
    for (int unsigned index = 0; index < DEPTH; index++) begin
      model_written[index] = 1'b0;
    end
    expect_valid = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    done = 1'b0;
    error_count = 0;
    check_count = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    if (!done) begin
      // Read data, also while held
      if (expect_valid) begin
        check_count <= check_count + 1;
        if (ram_rdata !== expect_data) begin
          error_count <= error_count + 1;
          $error("ram %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, ram_rdata, expect_data);
        end
      end

      // Model
      if (ram_en && ram_we) begin
        model_word[ram_addr] <= ram_wdata;
        model_written[ram_addr] <= 1'b1;
      end
      if (ram_en && !ram_we) begin
        expect_valid <= model_written[ram_addr];
        expect_data  <= model_word[ram_addr];
      end

      // Next access
      cycle <= cycle + 1;
      if (cycle == CYCLES) begin
        done   <= 1'b1;
        ram_en <= 1'b0;
      end else begin
        ram_en    <= ($urandom_range(3) != 0);
        ram_we    <= ($urandom_range(1) != 0);
        ram_addr  <= random_addr();
        ram_wdata <= random_word();
      end
    end
  end

endmodule
