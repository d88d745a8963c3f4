// Single-port RAM built from ASAP7 fakeram macros.
module pra_ram_1p_asap7 #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 88,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // MACRO TABLE
  // Areas are in thousandths of a square micrometre, from the Liberty files.
  localparam int unsigned Kinds = 15;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0, 1, 2, 3, 13, 14: return 64;
      4: return 128;
      5, 6, 7, 9, 10: return 256;
      8: return 2048;
      11: return 32;
      default: return 512;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3, 7: return 256;
      4, 10: return 64;
      5: return 32;
      6: return 34;
      8: return 39;
      9: return 128;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 56435;
      1: return 67185;
      2: return 75247;
      3: return 1517411;
      4, 5: return 343985;
      6: return 365484;
      7: return 2751883;
      8: return 3353857;
      9: return 1375941;
      10: return 687971;
      11: return 61810;
      12: return 171993;
      13: return 53748;
      default: return 59122;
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
  logic [MacroAddrW-1:0] macro_addr;
  logic [RowW-1:0] row;
  logic [RowW-1:0] read_row_q;
  logic [WideW-1:0] wdata_wide;
  logic [Rows-1:0][WideW-1:0] rdata_wide;

  assign macro_addr = MacroAddrW'(addr_i);
  assign row = (Rows > 1) ? RowW'(addr_i >> MacroAddrW) : '0;
  assign wdata_wide = WideW'(wdata_i);

  // The macro output is taken from the row of the last read. The read data
  // holds across writes and idle cycles only if the macro holds it.
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      read_row_q <= row;
    end
  end

  assign rdata_o = Width'(rdata_wide[read_row_q]);

  // MACROS
  for (genvar r = 0; r < Rows; r++) begin : gen_row
    logic enable;
    assign enable = req_i && (row == RowW'(r));

    for (genvar c = 0; c < Columns; c++) begin : gen_column
      logic [MacroWidth-1:0] wdata;
      logic [MacroWidth-1:0] rdata;
      assign wdata = wdata_wide[c*MacroWidth+:MacroWidth];
      assign rdata_wide[r][c*MacroWidth+:MacroWidth] = rdata;

      case (Kind)
        0: begin : gen_64x21
          fakeram7_64x21 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        1: begin : gen_64x25
          fakeram7_64x25 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        2: begin : gen_64x28
          fakeram7_64x28 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        3: begin : gen_64x256
          fakeram7_64x256 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        4: begin : gen_128x64
          fakeram7_128x64 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        5: begin : gen_256x32
          fakeram7_256x32 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        6: begin : gen_256x34
          fakeram7_256x34 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        7: begin : gen_256x256
          fakeram7_256x256 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        8: begin : gen_2048x39
          fakeram7_2048x39 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        9: begin : gen_256x128
          fakeram_256x128 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        10: begin : gen_256x64
          fakeram_256x64 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        11: begin : gen_32x46
          fakeram_32x46 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        12: begin : gen_512x8
          fakeram_512x8 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        13: begin : gen_64x20
          fakeram_64x20 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
        default:
        begin : gen_64x22
          fakeram_64x22 u_ram (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
      endcase
    end
  end

endmodule
