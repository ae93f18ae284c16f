`include "eul_assert.svh"

module eul_srt
  import eul_pkg::*;
#(
    parameter int unsigned NumIn     = 32,
    parameter int unsigned NumOut    = 12,
    parameter int unsigned NumInRows = 10,
    parameter int unsigned ItemW     = 24,
    parameter int unsigned KeyW      = 12,
    parameter int unsigned OutCycle  = 22
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         in_valid_i,
    input  row_t                         in_row_i,
    input  tag_t                         in_tag_i,
    input  logic [ NumIn-1:0][ItemW-1:0] in_item_i,
    output logic                         out_valid_o,
    output tag_t                         out_tag_o,
    output logic [NumOut-1:0][ItemW-1:0] out_item_o
);

  localparam int unsigned NumLists = (NumInRows < 3) ? NumInRows : 3;

  // cycles from the sample of row 0 to the first edge at which the list can load
  localparam int unsigned FirstLoad = (NumInRows == 1) ? 3 : NumInRows + 7;

  if (NumOut > NumIn || KeyW >= ItemW || NumInRows < 1 || NumInRows > NumRows) begin : gen_bad_shape
    $error("eul_srt: unsupported NumIn, NumOut, KeyW or NumInRows");
  end

  // the result of one crossing is held for ten cycles before the next replaces it
  if (OutCycle < FirstLoad + 1 || OutCycle > FirstLoad + CyclesPerXing) begin : gen_bad_cycle
    $error("eul_srt: OutCycle outside the window the pipeline can meet");
  end

  typedef logic [ItemW-1:0] item_t;

  // rank and place each row
  logic row_valid;
  row_t row_row;
  tag_t row_tag;
  item_t [NumOut-1:0] row_item;

  eul_srt_row #(
      .NumIn (NumIn),
      .NumOut(NumOut),
      .ItemW (ItemW),
      .KeyW  (KeyW)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .row_i  (in_row_i),
      .tag_i  (in_tag_i),
      .item_i (in_item_i),
      .valid_o(row_valid),
      .row_o  (row_row),
      .tag_o  (row_tag),
      .item_o (row_item)
  );

  // output strobe counted from row 0
  logic [OutCycle-2:0] load_q;
  logic load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q <= {load_q[OutCycle-3:0], in_valid_i && (in_row_i == '0)};
    end
  end

  assign load = load_q[OutCycle-2];

  if (NumInRows == 1) begin : gen_single
    logic out_valid_q;
    tag_t out_tag_q;
    item_t [NumOut-1:0] out_item_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
        out_tag_q   <= '0;
        out_item_q  <= '0;
      end else begin
        out_valid_q <= load;
        if (load) begin
          out_tag_q  <= row_tag;
          out_item_q <= row_item;
        end
      end
    end

    assign out_valid_o = out_valid_q;
    assign out_tag_o   = out_tag_q;
    assign out_item_o  = out_item_q;

    logic unused_row;
    assign unused_row = row_valid ^ (^row_row);

  end else begin : gen_merge
    logic done;
    tag_t done_tag;
    row_t [NumLists-1:0][NumOut-1:0] list_row;
    item_t [NumLists-1:0][NumOut-1:0] list_item;

    eul_srt_merge #(
        .NumOut   (NumOut),
        .NumInRows(NumInRows),
        .NumLists (NumLists),
        .ItemW    (ItemW),
        .KeyW     (KeyW)
    ) u_merge (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (row_valid),
        .row_i      (row_row),
        .tag_i      (row_tag),
        .item_i     (row_item),
        .done_o     (done),
        .tag_o      (done_tag),
        .list_row_o (list_row),
        .list_item_o(list_item)
    );

    eul_srt_final #(
        .NumOut  (NumOut),
        .NumLists(NumLists),
        .ItemW   (ItemW),
        .KeyW    (KeyW)
    ) u_final (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (done),
        .tag_i      (done_tag),
        .list_row_i (list_row),
        .list_item_i(list_item),
        .load_i     (load),
        .valid_o    (out_valid_o),
        .tag_o      (out_tag_o),
        .item_o     (out_item_o)
    );
  end

  // rows of a crossing arrive back to back with one tag
  `EUL_ASSERT_ROWS(Row, in_valid_i, in_row_i, in_tag_i, NumInRows)

  // the list lands OutCycle after row 0 with its tag
  /* verilator lint_off TICKCOUNT */  // simulation check only
  `EUL_ASSERT(OutAfterRow0, out_valid_o |-> $past(in_valid_i && (in_row_i == '0), OutCycle)
                            && (out_tag_o == $past(in_tag_i, OutCycle)))
  /* verilator lint_on TICKCOUNT */

  // eul_bdt and eul_gdl_pair read the list after its valid, up to the next list
  `EUL_ASSERT(OutHeld, !out_valid_o |-> $stable(out_tag_o) && $stable(out_item_o))

endmodule
