`verilator_config

// Only the files of rtl/hl_top.f are counted, so the lines below exclude nothing that is counted.
// They keep line counters out of the build.

// behavioural models of the SRAM macros, simulation only and not shipped
coverage_off -file "rtl/macros/*"

// testbenches and tests, whose tasks are inlined at every call and would double the C++ code
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/unit/*"
