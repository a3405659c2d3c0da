# Turns the localparams of a Verilog include file into preprocessor checks against pk_dfe_regs.h.

function literal(text,    digits) {
  gsub(/[ \t]/, "", text)
  if (text ~ /^[0-9]+$/) {
    return text
  }
  if (text ~ /^[0-9]+'[hH][0-9A-Fa-f_]+$/) {
    digits = text
    sub(/^[0-9]+'[hH]/, "", digits)
    gsub(/_/, "", digits)
    return "0x" digits
  }
  if (text ~ /^[0-9]+'[dD][0-9_]+$/) {
    digits = text
    sub(/^[0-9]+'[dD]/, "", digits)
    gsub(/_/, "", digits)
    return digits
  }
  return ""
}

BEGIN {
  checked = 0
  broken = 0
  print "#include \"pk_dfe_regs.h\""
  print ""
}

/^[ \t]*localparam/ {
  line = $0
  sub(/\/\/.*$/, "", line)
  kind = line
  sub(/^[ \t]*localparam[ \t]+/, "", kind)
  if (kind ~ /^integer[ \t]/) {
    is_integer = 1
    sub(/^integer[ \t]+/, "", kind)
  } else if (kind ~ /^\[[0-9]+:0\][ \t]/) {
    is_integer = 0
    sub(/^\[[0-9]+:0\][ \t]+/, "", kind)
  } else {
    printf("%s:%d: unparsed localparam: %s\n", FILENAME, FNR, $0) > "/dev/stderr"
    broken = 1
    next
  }
  name = kind
  sub(/[ \t]*=.*$/, "", name)
  # Without pick, every localparam of the file must be in the header
  if (pick != "" && name !~ pick) {
    next
  }
  text = kind
  sub(/^[^=]*=/, "", text)
  sub(/;.*$/, "", text)
  value = literal(text)
  if (value == "") {
    printf("%s:%d: unparsed value of %s: %s\n", FILENAME, FNR, name, text) > "/dev/stderr"
    broken = 1
    next
  }
  # A field position in the RTL is NAME_SHIFT in C
  cname = name
  if (is_integer && cname ~ /^PK_(CTRL|CMD|STAT|EVT|ALM|BUILD)_/ && cname !~ /_W$/) {
    sub(/_LSB$/, "", cname)
    cname = cname "_SHIFT"
  }
  printf("#if !defined(%s)\n#error \"%s (%s) is missing from pk_dfe_regs.h\"\n", cname, cname, name)
  printf("#elif (%s) != (%s)\n#error \"%s differs from %s = %s\"\n#endif\n", cname, value, cname, name, value)
  checked++
}

END {
  if (checked == 0) {
    printf("%s: no localparam checked\n", FILENAME) > "/dev/stderr"
    broken = 1
  }
  print ""
  print "typedef int pk_regmap_checked_t;"
  exit broken
}
