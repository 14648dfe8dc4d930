# Equivalence of mutant m12 with the design. Run from the top of the repository after the
# mutant run has written its copy under build/mutants/m12.
[gold]
read_slang -I rtl/include rtl/sptr_csr_cmd.v rtl/sptr_csr.v --top sptr_csr
prep -top sptr_csr

[gate]
read_slang -I build/mutants/m12/rtl/include build/mutants/m12/rtl/sptr_csr_cmd.v build/mutants/m12/rtl/sptr_csr.v --top sptr_csr
prep -top sptr_csr

# The padding of the staging view differs by construction; only what is read from it counts.
[match sptr_csr]
gold-nomatch acc_stage_view
gate-nomatch acc_stage_view

[strategy sat]
use sat
depth 3
