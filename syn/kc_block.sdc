# times in ps, loads in fF

set clk_period 3000

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The flops that launch and capture at the ports hang as deep in the system's clock
# tree as those inside the block, so the port delays are taken from the virtual clock
# clk_io and not from the edge at clk_i. It carries no latency here, because a fixed
# latency would be dropped once the clock tree is built. Synthesis and layout give it
# the arrival of clk_i at the registers instead. Against the ideal clk_i, the 50 ps
# input minimum delays cost about 21,900 hold buffers.
create_clock -name clk_io -period $clk_period

set clk [get_clocks clk_io]

# port groups
set apb_in [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set axi_ready_in [get_ports {m_axi_awready_i m_axi_wready_i m_axi_arready_i}]
set axi_resp_in [get_ports {m_axi_bid_i* m_axi_bresp_i* m_axi_bvalid_i}]
set axi_read_in [get_ports {m_axi_rid_i* m_axi_rdata_i* m_axi_rresp_i* m_axi_rlast_i m_axi_rvalid_i}]
set apb_out [get_ports {prdata_o* pready_o pslverr_o}]
set axi_out [get_ports {m_axi_aw*_o m_axi_w*_o m_axi_bready_o m_axi_ar*_o m_axi_rready_o}]

# The reset is released synchronously inside the block, so it is timed like
# any other input. The inst_id_i strap gets the same budget.
set_input_delay -clock $clk -max 600 [get_ports rst_ni]
set_input_delay -clock $clk -min 50 [get_ports rst_ni]
set_input_delay -clock $clk -max 600 [get_ports inst_id_i*]
set_input_delay -clock $clk -min 50 [get_ports inst_id_i*]

# apb, a fifth of the cycle for the bridge's flop and wire
set_input_delay -clock $clk -max 600 $apb_in
set_input_delay -clock $clk -min 50 $apb_in
set_output_delay -clock $clk -max 600 $apb_out
set_output_delay -clock $clk -min 0 $apb_out

# axi readies, a quarter of the cycle for the interconnect
set_input_delay -clock $clk -max 750 $axi_ready_in
set_input_delay -clock $clk -min 50 $axi_ready_in

# axi response channels, the same quarter cycle
set_input_delay -clock $clk -max 750 $axi_resp_in
set_input_delay -clock $clk -min 50 $axi_resp_in
set_input_delay -clock $clk -max 750 $axi_read_in
set_input_delay -clock $clk -min 50 $axi_read_in

# axi requests and readies, a quarter of the cycle to the interconnect's flops
set_output_delay -clock $clk -max 750 $axi_out
set_output_delay -clock $clk -min 0 $axi_out

# interrupts, a fifth of the cycle like apb
set_output_delay -clock $clk -max 600 [get_ports irq_o*]
set_output_delay -clock $clk -min 0 [get_ports irq_o*]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Recovery and removal at the asynchronous reset pins are not timed until the
# clock tree is built, because the synchronized reset net has no buffer tree
# before placement and its slack would steer repair to the wrong paths.
# reset_timing.tcl takes this exception back at the start of the clock tree step.
set_false_path -to [all_registers -async_pins]
