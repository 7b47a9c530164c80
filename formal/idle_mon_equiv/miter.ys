# =============================================================================
# miter.ys : cut both ring files of the idle monitor miter
# =============================================================================
flatten
cutpoint c:u_design.u_ring.* c:u_mutant.u_ring.*
