# drops the parameter values of the child instances in the top netlist, which opensta cannot read. every
# child is built at its default parameters, so nothing is lost.
/^  kc_[a-z0-9_]* #($/,/^  ) u_[a-z0-9_]* ($/ {
  s/^  \(kc_[a-z0-9_]*\) #($/  \1/
  /^    \./d
  s/^  ) \(u_[a-z0-9_]*\) ($/  \1 (/
}
