`verilator_config
// Macro models stand in for the PDK's SRAMs and follow their naming.
lint_off -rule DECLFILENAME -file "*/dv/sram/*"
lint_off -rule UNUSEDSIGNAL -file "*/dv/sram/*"
