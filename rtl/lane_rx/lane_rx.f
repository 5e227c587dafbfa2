rtl/lane_rx/ppr_lane_align.sv
rtl/lane_rx/ppr_lane_decode.sv
rtl/lane_rx/ppr_lane_columns.sv
rtl/lane_rx/ppr_lane_rx.sv
