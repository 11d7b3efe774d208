dv/sva/clb_hn_top_sva.sv
