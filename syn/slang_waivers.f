// Warning options for the slang run of lint, with the reason for each

// A cast to a named width restates the width of its operand in one build and
// widens or narrows it in the other, so it is kept in both.
-Wno-useless-cast

// A unique case keeps a default, so a select value outside the listed items
// still gives defined outputs after synthesis. unique still checks overlaps.
-Wno-case-redundant-default
