# Path metrics of the ACS ring stay within 4 * BM_MAX of each other, and so
# inside half the modulo range, for any branch metrics, restarts and resets.
# Each pair_U_V task proves the inductive bound for states U and V on the
# ACS output, the copy task proves that the other ring registers are its
# delayed copies, and the quad_Q and best_S tasks prove the best state.
# Run every task with --prefix, as -d takes a single task.
[tasks]
--pycode-begin--
for u in range(16):
  for v in range(u + 1, 16):
    output(f"pair_{u}_{v} pair")
output("copy")
for q in range(4):
  output(f"quad_{q} quad")
for s in range(16):
  output(f"best_{s} best")
--pycode-end--

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
--pycode-begin--
defines = "-D FORMAL"
if task is not None and task.startswith("pair_"):
  u, v = task.split("_")[1:]
  defines += f" -D ACS_PROOF_U={u} -D ACS_PROOF_V={v}"
elif task == "copy":
  defines += " -D ACS_PROOF_COPY"
elif task is not None and task.startswith("quad_"):
  defines += " -D ACS_PROOF_QUAD=" + task.split("_")[1]
elif task is not None and task.startswith("best_"):
  defines += " -D ACS_PROOF_BEST=" + task.split("_")[1]
output(f"read_slang {defines} -I . rft_sova_acs_unit.v rft_sova_acs.v rft_chk_acs.sv rft_fv_acs_spread.sv --top rft_fv_acs_spread")
--pycode-end--
prep -top rft_fv_acs_spread

[files]
rtl/include/rft_defs.vh
rtl/lane/rft_sova_acs_unit.v
rtl/lane/rft_sova_acs.v
dv/checkers/rft_chk_acs.sv
dv/formal/rft_fv_acs_spread.sv
