# read_slang drives an undriven net from a $buf with a constant x input; print each one
/^  cell /   { cell = $2; pending = "" }
/^  end/     { cell = "" }
cell == "$buf" && /connect \\A .*[0-9]+'[01]*x/ { pending = $0 }
cell == "$buf" && /connect \\Y/ && pending != "" { print "undriven:" $0; found = 1; pending = "" }
END          { exit found }
