`include "hl_tests_cmp.svh"
`include "hl_tests_pred.svh"
`include "hl_tests_mnt.svh"
`include "hl_tests_work.svh"
`include "hl_tests_err.svh"

`include "hl_tests_wake.svh"
