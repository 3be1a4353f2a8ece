`verilator_config

// TESTBENCH
lint_off -rule DECLFILENAME -file "dv/unit/*" -match "*MODULE name: 'tb'"  // every unit test's top is named tb, so the make rules can find it
