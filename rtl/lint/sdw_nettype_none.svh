// Implicit nets off for the checker lint

`default_nettype none
