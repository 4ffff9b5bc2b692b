# Candidate lines for the mutant draw: design statements before each file's assertion section
FNR == 1 { held = ""; in_chk = 0; in_cmt = 0; in_decl = 0; in_hdr = 0; in_elab = 0 }
/^[ \t]*\/\/ Assertions/ { in_chk = 1 }
in_chk { next }
{
  line = $0
  if (in_cmt) { if (line ~ /\*\//) { in_cmt = 0; sub(/.*\*\//, "", line) } else next }
  gsub(/\/\*([^*]|\*[^\/])*\*\//, "", line)
  if (line ~ /\/\*/) { in_cmt = 1; sub(/\/\*.*/, "", line) }
  sub(/\/\/.*/, "", line)
  gsub(/[ \t]+/, " ", line)
  gsub(/^ | $/, "", line)
  if (line == "") next
  # module header up to the end of the port list
  if (line ~ /^module /) in_hdr = 1
  if (in_hdr) { if (line ~ /\);$/) in_hdr = 0; next }
  # declarations, also over several lines up to their semicolon
  if (in_decl) { if (line ~ decl_end) in_decl = 0; next }
  if (line ~ /^(import|parameter|localparam|logic|wire|reg|int|genvar|typedef|function) /) {
    decl_end = (line ~ /\{$/) ? "^}.*;$" : ";$"
    if (line !~ /;$/ || line ~ /\{$/) in_decl = 1
    next
  }
  if (line ~ /^[a-z_][a-z0-9_]*_(t|e)( \[[^]]*\])? [a-z_][a-z0-9_]*;$/) next
  # elaboration-time parameter checks are assertions too (also their condition on the line before)
  if (line ~ /begin : g_bad_/) { in_elab = 1; if (line ~ /^begin/) held = ""; next }
  if (in_elab) { if (line == "end") in_elab = 0; next }
  # lines of structure keywords only
  if (line ~ /^(end|begin|else|end else|end else begin|else begin|endcase|endfunction|endmodule|always_comb|always_comb begin|always_ff @\(posedge i_clk\) begin|default: begin|\)+;?)$/) next
  # instance headers
  if (line ~ /^(olive_sync_[a-z_]+ (#\(|u_[a-z_]+ \()|\) u_[a-z_]+ \()$/) next
  if (held != "") print held
  held = FILENAME ":" FNR
}
ENDFILE { if (held != "") print held; held = "" }
