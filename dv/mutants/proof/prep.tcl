# Reads one side of a mutant proof: the unit with RAM stubs, flattened, as JSON.
# Arguments: rtl directory, build, top module, output JSON, include directory read first.
yosys -import

lassign [lrange $argv end-4 end] rtl build top out first

set files {}
set fh [open $rtl/emb_$build.f r]
foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#" || [string match "+incdir+*" $line]} {
        continue
    }
    if {[string match "*/emb_ram_1p.v" $line] || [string match "*/emb_ram_1r1w.v" $line] ||
        [string match "*/emb_ram_1r1w_mask.v" $line]} {
        continue
    }
    lappend files $rtl/[string range $line 4 end]
}
close $fh

set stub [file join [file dirname [info script]] ram_stub.v]
read_slang -I $first -I $rtl/include -I $rtl/build/$build --top $top $stub {*}$files
hierarchy -check -top $top
yosys proc
flatten
memory
opt_clean -purge

write_json $out
