# =============================================================================
# mutant-39.eqy : reset value of the reserved-pool extra count
# =============================================================================

# Both designs start from their own reset state, taken from one reset cycle in
# simulation, because the fault changes a reset value only. The gate's
# all-ones count lasts one cycle, and the shared count it lowers is read while
# the free-page pipeline still holds its reset zeros, so it stays below zero.

# Designs
[gold]
read_slang --top pk_ing_rx_pool @GOLD@/rtl/pkg/pk_pkg.sv @GOLD@/rtl/lib/pk_fifo.sv @GOLD@/rtl/pk_ing_rx/pk_ing_rx_pool.sv
prep -top pk_ing_rx_pool
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w pk_ing_rx_pool

[gate]
read_slang --top pk_ing_rx_pool @GATE@/rtl/pkg/pk_pkg.sv @GATE@/rtl/lib/pk_fifo.sv @GATE@/rtl/pk_ing_rx/pk_ing_rx_pool.sv
prep -top pk_ing_rx_pool
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w pk_ing_rx_pool

# Ports, registers and the grant are matched. The count, the held and shared
# counts, the free-page and pending pipeline and the set-aside tree are left
# inside the partitions, so the proof sees them leave reset together.
[match pk_ing_rx_pool]
nodefault
gold-match u_rsv_q.*_r
gold-nomatch u_rsv_q.*
gold-match i_*
gold-match o_*
gold-match aside_extra_r
gold-match aside_new_r
gold-match aside_r
gold-match count_r
gold-match dec_pipe_r
gold-match delta_extra_r
gold-match delta_r
gold-match desc_hold_r
gold-match free_any_r
gold-match free_descs_r
gold-match free_oh_r
gold-match hit_any_r
gold-match hit_min_r
gold-match hit_r
gold-match hit_valid_r
gold-match min_r
gold-match old_min_r
gold-match op_r
gold-match pages_extra_r
gold-match reserve_r
gold-match shrink_r
gold-match target_hit_r
gold-match target_oh_r
gold-match target_valid_r
gold-match tbl_op_r
gold-match tbl_op_valid_r
gold-match used_r
gold-match valid_r
gold-match voq_r
gold-match wait_r
gold-match state_r
gold-match check_granted

# Fewer, larger partitions
[partition pk_ing_rx_pool]
merge o_slot_*
merge count_r reserve_r
merge min_r aside_r
merge voq_r op_r

# Induction settles the partitions without inner state. PDR starts from the
# reset state, which the partitions with inner state need.
[strategy induction]
use sby
depth 2

[strategy pdr]
use sby
engine abc pdr
