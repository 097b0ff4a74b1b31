# Drops the parameter list of every black-box instance, which OpenSTA cannot read
/^  [A-Za-z_][A-Za-z0-9_]* #\($/ {
  module = $1
  skip = 1
  next
}
skip && /^  \) / {
  sub(/^  \)/, "  " module)
  skip = 0
  print
  next
}
skip { next }
{ print }
