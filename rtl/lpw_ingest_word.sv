module lpw_ingest_word
  import lpw_pkg::*;
(
    input  logic        [    PtWidth-1:0]                  pt,
    input  logic signed [   EtaWidth-1:0]                  eta,
    input  logic signed [   PhiWidth-1:0]                  phi,
    input  logic        [  TypeWidth-1:0]                  ptype,
    input  logic        [RegionWidth-1:0]                  region_last,
    input  logic        [            2:0][AbsEtaWidth-1:0] eta_bound,
    output logic                                           present,
    output logic                                           charged,
    output logic                                           neutral,
    output logic                                           phi_ok,
    output logic        [RegionWidth-1:0]                  region
);

  logic [AbsEtaWidth-1:0] abs_eta;
  logic [2:0] above;

  assign present = pt != '0;

  // class by type
  always_comb begin
    charged = 1'b0;
    neutral = 1'b0;
    case (ptype)
      TypeChargedHadron, TypeElectron, TypeMuon: charged = 1'b1;
      TypeNeutralHadron, TypePhoton: neutral = 1'b1;
      default: ;
    endcase
  end

  assign phi_ok  = (phi >= PhiWidth'(PhiMin)) && (phi <= PhiWidth'(PhiMax));

  // region is the count of bounds at or below |eta|, -2048 gives 2048
  assign abs_eta = $unsigned(eta[EtaWidth-1] ? -eta : eta);

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      above[i] = (RegionWidth'(i) < region_last) && (abs_eta >= eta_bound[i]);
    end
    region = RegionWidth'(above[0]) + RegionWidth'(above[1]) + RegionWidth'(above[2]);
  end

endmodule
