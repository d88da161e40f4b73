# Port-only Verilog modules of LEF macros, for reading the RTL without the macros' bodies

$1 == "MACRO" { name = $2; count = 0; delete width; delete dir; delete order; next }
$1 == "PIN" { pin = $2; sub(/\[.*/, "", pin); bit = $2; sub(/^[^[]*\[?/, "", bit); sub(/\]/, "", bit)
  if (!(pin in width)) { order[++count] = pin; width[pin] = 0 }
  if (bit != "" && bit + 1 > width[pin]) width[pin] = bit + 1
  next }
$1 == "DIRECTION" && pin != "" { dir[pin] = tolower($2) }
$1 == "USE" && ($2 ~ /POWER|GROUND/) { dir[pin] = "supply" }
$1 == "END" && $2 == name {
  printf "module %s (", name
  sep = ""
  for (i = 1; i <= count; i++) {
    p = order[i]
    if (dir[p] == "supply") continue
    range = width[p] ? sprintf("[%d:0] ", width[p] - 1) : ""
    printf "%s\n  %s logic %s%s", sep, (dir[p] == "output" ? "output" : "input"), range, p
    sep = ","
  }
  printf "\n);\nendmodule\n\n"
}
