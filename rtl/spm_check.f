// Bound checkers of units only in the spm build (none yet)
