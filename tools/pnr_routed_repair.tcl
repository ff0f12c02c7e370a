# slew, capacitance, setup and hold on the extracted wires of the routed design; the changed
# nets are routed and extracted again
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)]
