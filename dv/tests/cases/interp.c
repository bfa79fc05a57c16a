volatile int sink;

enum { OP_PUSH, OP_ADD, OP_SUB, OP_DUP, OP_SWAP, OP_XOR, OP_SHL, OP_POP, OP_END };

// A bytecode program whose opcode sequence repeats, so the target of the
// dispatch jump follows from the targets before it.
static const unsigned char code[] = {
    OP_PUSH, 3, OP_PUSH, 4, OP_ADD, OP_DUP, OP_SHL, OP_PUSH, 9, OP_XOR, OP_SWAP,
    OP_SUB, OP_DUP, OP_PUSH, 1, OP_ADD, OP_XOR, OP_POP, OP_PUSH, 2, OP_SHL,
    OP_DUP, OP_SWAP, OP_SUB, OP_POP, OP_END,
};

__attribute__((noinline)) static int execute(const unsigned char *pc)
{
  int stack[16];
  int sp = 0;
  int a;

  stack[sp++] = 1;
  for (;;) {
    switch (*pc++) {
    case OP_PUSH:
      stack[sp++] = *pc++;
      break;
    case OP_ADD:
      sp--;
      stack[sp - 1] += stack[sp];
      break;
    case OP_SUB:
      sp--;
      stack[sp - 1] -= stack[sp];
      break;
    case OP_DUP:
      stack[sp] = stack[sp - 1];
      sp++;
      break;
    case OP_SWAP:
      a = stack[sp - 1];
      stack[sp - 1] = stack[sp - 2];
      stack[sp - 2] = a;
      break;
    case OP_XOR:
      sp--;
      stack[sp - 1] ^= stack[sp];
      break;
    case OP_SHL:
      stack[sp - 1] <<= 1;
      break;
    case OP_POP:
      sp--;
      break;
    default:
      return stack[sp - 1];
    }
  }
}

int main(void)
{
  int total = 0;

  for (int round = 0; round < 60; round++) {
    total += execute(code);
    sink = total;
  }
  return 0;
}
