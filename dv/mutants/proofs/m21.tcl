# Reads the AW queue width and depth that each version of cd_axm_wr declares
# and proves the queue at the gate width equivalent to the queue at the gold
# width on the gold payload. Arguments: gold tree, gate tree.
yosys -import

proc awq_shape {tree} {
    set handle [open "$tree/rtl/cd_axm/cd_axm_wr.v"]
    set text [read $handle]
    close $handle
    if {![regexp {localparam\s+integer\s+AW_W\s*=\s*(\d+)\s*;} $text -> width]} {
        error "no AW_W in $tree/rtl/cd_axm/cd_axm_wr.v"
    }
    if {![regexp {cd_fifo\s*#\s*\(\s*\.WIDTH\(AW_W\),\s*\.DEPTH\((\d+)\)\s*\)\s*u_awq} $text -> depth]} {
        error "no u_awq queue of AW_W bits in $tree/rtl/cd_axm/cd_axm_wr.v"
    }
    return [list $width $depth]
}

lassign $argv gold gate
lassign [awq_shape $gold] gold_width gold_depth
lassign [awq_shape $gate] gate_width gate_depth
if {$gold_depth != $gate_depth} {
    error "AW queue depth differs: $gold_depth against $gate_depth"
}
puts "AW queue: gold $gold_width bits, gate $gate_width bits, depth $gold_depth"

foreach {side width} [list gold $gold_width gate $gate_width] {
    read_slang $gold/dv/mutants/proofs/m21_queue.sv -F $gold/rtl/common/cd_common.f \
        --top m21_queue -G PAYLOAD=$gold_width -G WIDTH=$width -G DEPTH=$gold_depth
    hierarchy -top m21_queue
    procs
    flatten
    opt_clean
    memory_map
    opt -full
    clean
    splitnets
    renames -top $side
    design -stash $side
}
script $gold/dv/mutants/proofs/equiv_tail.ys
