+define+COMB_STANDIN
dv/unit/combiner/comb_standin.sv
