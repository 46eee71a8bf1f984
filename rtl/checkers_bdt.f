// input
// merge feature
// engine score
// regs out
