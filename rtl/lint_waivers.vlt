`verilator_config

// TESTBENCH
lint_off -rule DECLFILENAME -file "dv/unit/*" -match "*MODULE name: 'tb'"  // every unit test's top is named tb, so the make rules can find it

// SECDED
lint_off -rule VARHIDDEN -file "*/dmsc_secded.vh"  // the check-width function's locals are flagged once a module holds many decoders, a false report in this Verilator version
