// Testbench harness

#ifndef ZF_HARNESS_H
#define ZF_HARNESS_H

#include "zf_apb.h"
#include "zf_axi_checker.h"
#include "zf_bench.h"
#include "zf_dram.h"
#include "zf_env.h"
#include "zf_errors.h"
#include "zf_flat_memory.h"
#include "zf_pins.h"
#include "zf_random.h"
#include "zf_runner.h"
#include "zf_scoreboard.h"
#include "zf_traffic.h"
#include "zf_u_decoder.h"
#include "zf_up_master.h"

#endif
