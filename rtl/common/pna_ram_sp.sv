// Single-port RAM wrapper with a one-cycle read.
module pna_ram_sp #(
    parameter  int unsigned Depth   = 256,
    parameter  int unsigned Width   = 32,
    // 1 maps the array onto few macros for its placed area and a short read mux, with a read select
    // flop at each macro
    parameter  bit          Compact = 1'b0,
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "pna_assert.svh"

`ifdef PNA_ASAP7
  // ASAP7 MACROS
  // The macro kind is chosen at elaboration. By default it is the kind that wastes the fewest bits.
  // For Compact it is the kind whose macros with their placement halos cover the least area, among
  // those that need at most CompactRows rows, because every row adds a level to the read mux. An array
  // is built from flops only when that takes less area than its macros, which holds for about a
  // hundred bits or fewer, and the flow refuses flop arrays above 4,096 bits in any case.
  localparam int unsigned NumKinds = 9;
  localparam int unsigned KindDepth[NumKinds] = '{256, 64, 2048, 256, 256, 128, 64, 64, 64};
  // Macro areas, 0.01 um2
  localparam int unsigned KindArea[NumKinds] = '{
      279300,
      155610,
      338698,
      37506,
      35112,
      36115,
      8778,
      7866,
      6171
  };
  // Macro areas with a 6 um placement halo on each side, as the layout places them, 0.01 um2
  localparam int unsigned KindSiteArea[NumKinds] = '{
      434400,
      266070,
      577414,
      113022,
      109944,
      96499,
      47934,
      45198,
      40623
  };
  localparam int unsigned FlopBitArea = 55;  // 0.01 um2, flop and read mux per bit
  localparam int unsigned KindWidth[NumKinds] = '{256, 256, 39, 34, 32, 64, 28, 25, 21};

  localparam int unsigned CompactRows = 4;

  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    longint unsigned best_cost = '1;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      longint unsigned rows = (Depth + KindDepth[k] - 1) / KindDepth[k];
      longint unsigned cols = (Width + KindWidth[k] - 1) / KindWidth[k];
      longint unsigned cost = rows * cols * KindDepth[k] * KindWidth[k];
      if (Compact) begin
        cost = rows * cols * KindSiteArea[k] + ((rows > CompactRows) ? 64'd1 << 40 : 64'd0);
      end
      if (cost < best_cost) begin
        best_cost = cost;
        best = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = pick_kind();
  localparam int unsigned MacroDepth = KindDepth[Kind];
  localparam int unsigned MacroWidth = KindWidth[Kind];
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam bit UseFlops = (Depth * Width <= 4096) &&
      (longint'(Depth) * Width * FlopBitArea <= longint'(Rows) * Cols * KindArea[Kind]);

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end else begin : g_macros
    logic [RowW-1:0] row;
    logic [MacroAddrW-1:0] macro_addr;
    localparam int unsigned PadCopies = (Cols * MacroWidth + Width - 1) / Width;
    logic [Cols*MacroWidth-1:0] wdata_pad;
    logic [Cols*MacroWidth-1:0] rdata_row [Rows];

    // Spare columns take copies of the data rather than constants, so that no tie cell is placed at
    // each spare pin of a macro.
    assign wdata_pad  = (Cols * MacroWidth)'({PadCopies{wdata_i}});
    assign macro_addr = MacroAddrW'(addr_i);
    if (Rows > 1) begin : g_row
      assign row = addr_i[AddrW-1-:RowW];
    end else begin : g_one_row
      assign row = '0;
    end

    // READ MUX
    if (Compact && Rows > 1) begin : g_compact_mux
      logic [Rows-1:0][Cols-1:0] pick_q;
      logic [Cols*MacroWidth-1:0] rdata_any;

      // The select flops of one row are kept apart, so that each sits at its own macro's outputs
      for (genvar r = 0; r < Rows; r++) begin : g_pick_rows
        for (genvar c = 0; c < Cols; c++) begin : g_pick_cols
          (* keep *)
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              pick_q[r][c] <= 1'b0;
            end else if (req_i && !we_i) begin
              pick_q[r][c] <= row == RowW'(r);
            end
          end
        end
      end

      always_comb begin
        rdata_any = '0;
        for (int r = 0; r < Rows; r++) begin
          for (int c = 0; c < Cols; c++) begin
            rdata_any[c*MacroWidth+:MacroWidth] |= rdata_row[r][c*MacroWidth+:MacroWidth] &
                {MacroWidth{pick_q[r][c]}};
          end
        end
      end

      assign rdata_o = rdata_any[Width-1:0];
    end else begin : g_row_mux
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = rdata_row[row_q][Width-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic ce;
      assign ce = req_i && (row == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;
        pna_asap7_sp_macro #(
            .Kind (Kind),
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .ce_i   (ce),
            .we_i   (ce && we_i),
            .addr_i (macro_addr),
            .wdata_i(wd),
            .rdata_o(rd)
        );
      end
    end
  end
`else
  // BEHAVIORAL MODEL
  // Read data is valid only in the cycle after a read. After a write or an idle cycle the model drives
  // scrambled data (a fresh random word under Verilator, X in other simulators, a free value in formal
  // proofs), so that a user that relies on the output holding fails.
  logic [Width-1:0] mem_q[Depth];
  logic             read;

  assign read = req_i && !we_i;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

`ifdef FORMAL
  logic [Width-1:0] rdata_q;
  logic             read_q;
  logic [Width-1:0] scramble;  // undriven, a free value once the proof runs setundef -anyseq

  always_ff @(posedge clk_i) begin
    read_q <= read;
    if (read) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = read_q ? rdata_q : scramble;
`elsif SYNTHESIS
  always_ff @(posedge clk_i) begin
    if (read) begin
      rdata_o <= mem_q[addr_i];
    end
  end
`elsif VERILATOR
  // The noise comes from a generator of the model's own, so that the testbench's random stream is the
  // same whatever the RAMs do. Its start state is the simulator's random initial value.
  localparam int unsigned NoiseCopies = (Width + 63) / 64;
  logic [63:0] noise_q;
  logic [63:0] noise_next;

  always_comb begin
    noise_next = (noise_q == '0) ? 64'h9e37_79b9_7f4a_7c15 : noise_q;
    noise_next = noise_next ^ (noise_next << 13);
    noise_next = noise_next ^ (noise_next >> 7);
    noise_next = noise_next ^ (noise_next << 17);
  end

  always_ff @(posedge clk_i) begin
    noise_q <= noise_next;
    rdata_o <= read ? mem_q[addr_i] : Width'({NoiseCopies{noise_next}});
  end
`else
  always_ff @(posedge clk_i) begin
    rdata_o <= read ? mem_q[addr_i] : 'x;
  end
`endif
`endif

  // ASSERTIONS
  `PNA_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth))
  `PNA_ASSERT_KNOWN(req_known, req_i)
  `PNA_ASSERT_KNOWN(request_known, req_i ? {we_i, addr_i} : '0)

endmodule
