`include "hbd_tb_env_macros.svh"

package hbd_tb_env_pkg;

`include "hbd_regs.vh"
`include "hbd_tb_env_dpi.svh"
`include "hbd_tb_env_types.svh"
`include "hbd_tb_env_core.svh"
`include "hbd_tb_env_mem.svh"
`include "hbd_tb_env_drivers.svh"
`include "hbd_tb_env_scoreboard.svh"
`include "hbd_tb_env_cases.svh"
`include "hbd_tb_env_top.svh"

endpackage
