// Two-port RAM built from ASAP7 fakeregfile macros.
module pra_ram_1r1w_asap7 #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 1024,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // MACRO TABLE
  // Areas are in thousandths of a square micrometre, from the Liberty files.
  localparam int unsigned Kinds = 3;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    return (kind == 0) ? 46 : 64;
  endfunction

  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 82413;
      1: return 229324;
      default: return 275188;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((Depth + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((Width + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int unsigned cheapest_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < Kinds; kind++) begin
      if (longint'(tile_count(
              kind
          )) * kind_area(
              kind
          ) < longint'(tile_count(
              best
          )) * kind_area(
              best
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = cheapest_kind();
  localparam int unsigned MacroDepth = kind_depth(Kind);
  localparam int unsigned MacroWidth = kind_width(Kind);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WideW = Columns * MacroWidth;

  // ADDRESS SPLIT
  logic [MacroAddrW-1:0] macro_waddr;
  logic [MacroAddrW-1:0] macro_raddr;
  logic [RowW-1:0] write_row;
  logic [RowW-1:0] read_row;
  logic [RowW-1:0] read_row_q;
  logic [WideW-1:0] wdata_wide;
  logic [Rows-1:0][WideW-1:0] rdata_wide;

  assign macro_waddr = MacroAddrW'(waddr_i);
  assign macro_raddr = MacroAddrW'(raddr_i);
  assign write_row = (Rows > 1) ? RowW'(waddr_i >> MacroAddrW) : '0;
  assign read_row = (Rows > 1) ? RowW'(raddr_i >> MacroAddrW) : '0;
  assign wdata_wide = WideW'(wdata_i);

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_row_q <= read_row;
    end
  end

  assign rdata_o = Width'(rdata_wide[read_row_q]);

  // MACROS
  for (genvar r = 0; r < Rows; r++) begin : gen_row
    logic write_enable;
    logic read_enable;
    assign write_enable = we_i && (write_row == RowW'(r));
    assign read_enable  = re_i && (read_row == RowW'(r));

    for (genvar c = 0; c < Columns; c++) begin : gen_column
      logic [MacroWidth-1:0] wdata;
      logic [MacroWidth-1:0] rdata;
      assign wdata = wdata_wide[c*MacroWidth+:MacroWidth];
      assign rdata_wide[r][c*MacroWidth+:MacroWidth] = rdata;

      case (Kind)
        0: begin : gen_32x46
          fakeregfile_32x46 u_ram (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(rdata),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end
        1: begin : gen_64x64
          fakeregfile_64x64 u_ram (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(rdata),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end
        default:
        begin : gen_128x64
          fakeregfile_128x64 u_ram (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(rdata),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end
      endcase
    end
  end

endmodule
