`include "eul_assert.svh"

module eul_gdl_eng
  import eul_pkg::*;
  import eul_gdl_pkg::*;
#(
    parameter int unsigned Copies = 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              word_valid_i,
    input  logic       [  TblRowIdxW-1:0]                     word_row_i,
    input  cond_word_t                                        word_i,
    input  eg_obj_t    [ NumEgSorted-1:0]                     eg_i,
    input  jet_t       [NumJetSorted-1:0]                     jet_i,
    input  muon_t      [ NumMuSorted-1:0]                     mu_i,
    input  logic       [            31:0]                     sum_bits_i,
    output logic       [      Copies-1:0][CondsPerEngine-1:0] cond_o
);

  localparam int unsigned NumObjSlots = (NumEgSorted > NumJetSorted) ? NumEgSorted : NumJetSorted;

  // condition word, with the list select copied per object slot
  logic word_valid_q;
  logic [TblRowIdxW-1:0] word_row_q;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the condition word
  cond_word_t word_q;
  // verilator lint_on UNUSEDSIGNAL
  cond_obj_e [NumObjSlots-1:0] obj_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_row_q <= '0;
      word_q <= '0;
      obj_q <= {NumObjSlots{ObjNone}};
    end else begin
      word_valid_q <= word_valid_i;
      word_q <= word_i;
      obj_q <= {NumObjSlots{word_i.obj}};
      if (word_valid_i) begin
        word_row_q <= word_row_i;
      end
    end
  end

  // objects of the selected list against the cuts
  logic [NumObjSlots-1:0] pass_d;

  always_comb begin
    for (int i = 0; i < NumObjSlots; i++) begin
      logic valid;
      logic [CondThrW-1:0] et;
      logic [EtaQW-1:0] eta;
      logic sel_ok;
      valid = 1'b0;
      et = '0;
      eta = '0;
      sel_ok = 1'b0;
      unique case (obj_q[i])
        ObjEg: begin
          if (i < NumEgSorted) begin
            valid = eg_i[i].cand.valid;
            et = CondThrW'(eg_i[i].cand.et);
            eta = EtaQW'(eg_i[i].cand.eta);
            sel_ok = word_q.sel[3'(eg_i[i].cat)];
          end
        end
        ObjJet: begin
          if (i < NumJetSorted) begin
            valid = jet_i[i].valid;
            et = CondThrW'(jet_i[i].et);
            eta = EtaQW'(jet_i[i].eta);
            sel_ok = 1'b1;
          end
        end
        ObjMu: begin
          if (i < NumMuSorted) begin
            valid = mu_i[i].valid;
            et = CondThrW'(mu_i[i].pt);
            eta = mu_i[i].eta;
            sel_ok = (mu_i[i].quality >= word_q.sel[3:0]) && (mu_i[i].iso || !word_q.sel[4]);
          end
        end
        default: ;
      endcase
      pass_d[i] = valid && sel_ok && (et >= word_q.thr) && (eta >= word_q.eta_min) &&
                  (eta <= word_q.eta_max);
    end
  end

  logic pass_valid_q;
  logic [TblRowIdxW-1:0] pass_row_q;
  logic [NumObjSlots-1:0] pass_q;
  cond_type_e kind_q;
  logic [MinCountW-1:0] min_count_q;
  logic sum_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
      pass_row_q <= '0;
      pass_q <= '0;
      kind_q <= CondFalse;
      min_count_q <= '0;
      sum_bit_q <= 1'b0;
    end else begin
      pass_valid_q <= word_valid_q;
      if (word_valid_q) begin
        pass_row_q <= word_row_q;
        pass_q <= pass_d;
        kind_q <= word_q.kind;
        min_count_q <= word_q.min_count;
        sum_bit_q <= sum_bits_i[{word_q.thr[2:0], word_q.obj}];
      end
    end
  end

  // count and type
  logic [MinCountW-1:0] count;
  logic cond_d;

  always_comb begin
    count = '0;
    for (int i = 0; i < NumObjSlots; i++) begin
      count += MinCountW'(pass_q[i]);
    end
  end

  // pair conditions are not built yet, so types 4 to 7 read as false
  always_comb begin
    unique case (kind_q)
      CondCount:  cond_d = (count >= min_count_q);
      CondSumBit: cond_d = sum_bit_q;
      CondTrue:   cond_d = 1'b1;
      default:    cond_d = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_o <= '0;
    end else if (pass_valid_q) begin
      for (int c = 0; c < Copies; c++) begin
        cond_o[c][pass_row_q] <= cond_d;
      end
    end
  end

  `EUL_ASSERT(RowsInOrder,
              word_valid_q && word_valid_i |-> word_row_i == word_row_q + TblRowIdxW'(1))

endmodule
